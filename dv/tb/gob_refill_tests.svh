// Random traffic at the top of a book side

class gob_refill_tests extends gob_tests;

  // One lane is one book side with its own price region, offsets from the book's base
  int unsigned     lane_book                     [$];
  bit              lane_side                     [$];
  int              lane_low                      [$];
  int              lane_high                     [$];
  int              lane_anchor                   [$];

  // Orders at each level of a lane, and every lane's levels best first
  longint unsigned lane_orders[int unsigned][int]    [$];
  int              ranked                        [$];

  // Price lattice, levels kept per lane, and the chance of a second order on a level
  int              spacing;
  int              level_floor;
  int              level_ceiling;
  int              stack_percent;

  // Far levels beyond each lane's window, which no event touches
  int              far_tail;

  // Events sent, by kind
  longint          removals;
  longint          adds_ahead;
  longint          adds_behind;
  longint          moves;
  longint          longest_run;

  // Chain bursts: new levels that push the eighth out, new eighth and ninth levels, REPLACEs
  // across the best and partial EXECUTEs
  longint          pushes;
  longint          tail_adds;
  longint          crossings;
  longint          partials;

  // Alternating bursts: DELETEs of the best, and turns of output backpressure
  longint          deletes;
  longint          near_tail_adds;
  int              ready_turn;
  int              ready_low;
  int              turns_held;

  // Removal runs: orders taken off levels that stay, orders added behind the tail, partial
  // CANCELs, moves of the best behind the tail, same-tick pairs and beats woven in from other lanes
  longint          runs;
  longint          stays;
  longint          behind_orders;
  longint          partial_cancels;
  longint          best_behind;
  longint          tick_pairs;
  longint          woven;
  int              mix_percent;
  int              weave_percent;

  // Ticks of each lane's region, three buckets unless a removal run in the no-far build asks
  // for the whole window
  int              region_ticks;

  function new(gob_env env);
    super.new(env);
  endfunction

  function int price_of(int unsigned lane, int offset);
    return base_of(lane_book[lane]) + offset;
  endfunction

  // Offsets of the lane's lattice, best first
  function void lattice(int unsigned lane, ref int points[$]);
    points.delete();
    if (lane_side[lane] == SIDE_BID) begin
      for (int offset = lane_high[lane]; offset >= lane_low[lane]; offset -= spacing) begin
        points.push_back(offset);
      end
    end else begin
      for (int offset = lane_low[lane]; offset <= lane_high[lane]; offset += spacing) begin
        points.push_back(offset);
      end
    end
  endfunction

  // Levels of the lane, best first
  function void rank_levels(int unsigned lane);
    int offset;
    ranked.delete();
    if (!lane_orders.exists(lane)) return;
    if (lane_side[lane] == SIDE_BID) begin
      if (lane_orders[lane].last(offset)) begin
        do ranked.push_back(offset); while (lane_orders[lane].prev(offset));
      end
    end else begin
      if (lane_orders[lane].first(offset)) begin
        do ranked.push_back(offset); while (lane_orders[lane].next(offset));
      end
    end
  endfunction

  function int level_count(int unsigned lane);
    return lane_orders.exists(lane) ? lane_orders[lane].num() : 0;
  endfunction

  // Free lattice points whose rank among the levels falls in [first, last]. A point's rank is
  // the number of levels better than it.
  function void free_points(int unsigned lane, int first, int last, ref int found[$]);
    int points [$];
    int better;
    found.delete();
    rank_levels(lane);
    lattice(lane, points);
    better = 0;
    foreach (points[index]) begin
      if (lane_orders[lane].exists(points[index])) begin
        better++;
        continue;
      end
      if (better > last) break;
      if (better >= first) found.push_back(points[index]);
    end
  endfunction

  function gob_event_t add_at(int unsigned lane, int offset);
    longint unsigned id;
    int unsigned     qty;
    int              better;

    // Count it by the levels ahead of it
    rank_levels(lane);
    better = 0;
    foreach (ranked[index]) begin
      if (lane_side[lane] == SIDE_BID ? ranked[index] > offset : ranked[index] < offset) better++;
    end
    if (better < 8) adds_ahead++;
    else adds_behind++;

    id  = new_id();
    qty = 1 + $urandom_range(999);
    shadow.add(lane_book[lane], id, lane_side[lane], price_of(lane, offset), qty);
    lane_orders[lane][offset].push_back(id);
    return beat(EV_ADD, lane_book[lane], lane_side[lane], id, price_of(lane, offset), qty);
  endfunction

  function void forget(int unsigned lane, int offset, longint unsigned id);
    for (int index = 0; index < lane_orders[lane][offset].size(); index++) begin
      if (lane_orders[lane][offset][index] == id) begin
        lane_orders[lane][offset].delete(index);
        break;
      end
    end
    if (lane_orders[lane][offset].size() == 0) lane_orders[lane].delete(offset);
  endfunction

  // Move one order to another offset of its lane
  function gob_event_t move_to(int unsigned lane, int from, longint unsigned id, int offset);
    int unsigned qty;
    qty = 1 + $urandom_range(999);
    forget(lane, from, id);
    lane_orders[lane][offset].push_back(id);
    shadow.order[lane_book[lane]][id].price = price_of(lane, offset);
    shadow.order[lane_book[lane]][id].qty   = qty;
    return beat(EV_REPLACE, lane_book[lane], 0, id, price_of(lane, offset), qty);
  endfunction

  // Take one order off the best level, by any removing type or by a move behind the cache tail
  function gob_event_t remove_best(int unsigned lane);
    int               best;
    int               behind[$];
    longint unsigned  id;
    gob_model_order_t entry;
    int unsigned      book;

    rank_levels(lane);
    book = lane_book[lane];
    best = ranked[0];
    if (best == lane_anchor[lane] && lane_orders[lane][best].size() == 1) return add_ahead(lane);
    removals++;
    id = lane_orders[lane][best][$urandom_range(lane_orders[lane][best].size()-1)];
    if (best == lane_anchor[lane]) begin
      while (id == lane_orders[lane][best][0]) begin
        id = lane_orders[lane][best][$urandom_range(lane_orders[lane][best].size()-1)];
      end
    end
    entry = shadow.order[book][id];
    case ($urandom_range(
        7
    ))
      0, 1: begin
        forget(lane, best, id);
        shadow.remove(book, id);
        return beat(EV_DELETE, book, 0, id, 0, 0);
      end
      2, 3: begin
        forget(lane, best, id);
        shadow.remove(book, id);
        return beat(EV_EXECUTE, book, 0, id, 0, entry.qty);
      end
      4: begin
        forget(lane, best, id);
        shadow.remove(book, id);
        return beat(EV_CANCEL, book, 0, id, 0, entry.qty);
      end
      default: begin
        free_points(lane, 8, 15, behind);
        if (behind.size() == 0) begin
          forget(lane, best, id);
          shadow.remove(book, id);
          return beat(EV_DELETE, book, 0, id, 0, 0);
        end
        return move_to(lane, best, id, behind[$urandom_range(behind.size()-1)]);
      end
    endcase
  endfunction

  // New level or second order ahead of the cache tail, among the best eight
  function gob_event_t add_ahead(int unsigned lane);
    int points[$];
    rank_levels(lane);
    if ($urandom_range(99) < stack_percent && ranked.size() > 0) begin
      return add_at(lane, ranked[$urandom_range((ranked.size()<8)?ranked.size()-1 : 7)]);
    end
    free_points(lane, 0, 7, points);
    if (points.size() == 0) free_points(lane, 0, 1000, points);
    if (points.size() == 0) return add_at(lane, ranked[0]);

    // Favour a new best, which pushes a level out of the cache
    if ($urandom_range(2) == 0 && ranked.size() > 0 && points[0] != ranked[0]) begin
      free_points(lane, 0, 0, points);
      if (points.size() == 0) free_points(lane, 0, 7, points);
      return add_at(lane, points[points.size()-1]);
    end
    return add_at(lane, points[$urandom_range(points.size()-1)]);
  endfunction

  // New level just behind the cache tail
  function gob_event_t add_behind(int unsigned lane);
    int points[$];
    free_points(lane, 8, 15, points);
    if (points.size() == 0) return add_ahead(lane);
    return add_at(lane, points[$urandom_range(points.size()-1)]);
  endfunction

  // Move an order between the cache and the levels behind its tail
  function gob_event_t move_across(int unsigned lane);
    int              points[$];
    int              from;
    longint unsigned id;
    rank_levels(lane);
    if (ranked.size() < 2) return add_ahead(lane);
    if ($urandom_range(1) == 0) begin
      from = ranked[$urandom_range((ranked.size()<8)?ranked.size()-1 : 7)];
      free_points(lane, 8, 15, points);
    end else begin
      from = ranked[(ranked.size()>8)?8+$urandom_range(ranked.size()-9) : ranked.size()-1];
      free_points(lane, 0, 7, points);
    end
    id = lane_orders[lane][from][$urandom_range(lane_orders[lane][from].size()-1)];
    if (points.size() == 0 || (from == lane_anchor[lane] && id == lane_orders[lane][from][0])) begin
      return add_behind(lane);
    end
    moves++;
    return move_to(lane, from, id, points[$urandom_range(points.size()-1)]);
  endfunction

  // New level whose rank among the levels falls in [first, last], or an add ahead of the tail
  function gob_event_t add_rank(int unsigned lane, int first, int last, ref longint made);
    int points[$];
    free_points(lane, first, last, points);
    if (points.size() == 0) return add_ahead(lane);
    made++;
    return add_at(lane, points[$urandom_range(points.size()-1)]);
  endfunction

  // A new level between the third and fourth, which pushes the eighth out of a full cache
  function gob_event_t push_out(int unsigned lane);
    return add_rank(lane, 3, 3, pushes);
  endfunction

  // A new eighth or ninth level, just ahead of or just past the tail of a full cache
  function gob_event_t tail_add(int unsigned lane);
    return add_rank(lane, 7, 8, tail_adds);
  endfunction

  // REPLACE across the best: a deeper order to a new best, or the best to behind it
  function gob_event_t cross_best(int unsigned lane);
    int              points[$];
    int              from;
    longint unsigned id;
    rank_levels(lane);
    if (ranked.size() < 3) return add_ahead(lane);
    if ($urandom_range(1) == 0) begin
      free_points(lane, 0, 0, points);
      from = ranked[1+$urandom_range((ranked.size()<10)?ranked.size()-2 : 8)];
    end else begin
      free_points(lane, 1, 8, points);
      from = ranked[0];
    end
    id = lane_orders[lane][from][$urandom_range(lane_orders[lane][from].size()-1)];
    if (points.size() == 0 || (from == lane_anchor[lane] && id == lane_orders[lane][from][0])) begin
      return remove_best(lane);
    end
    crossings++;
    moves++;
    return move_to(lane, from, id, points[$urandom_range(points.size()-1)]);
  endfunction

  // EXECUTE of part of an order on one of the eight best levels
  function gob_event_t partial_exec(int unsigned lane);
    int              level;
    longint unsigned id;
    int unsigned     book;
    int unsigned     qty;
    rank_levels(lane);
    book  = lane_book[lane];
    level = ranked[$urandom_range((ranked.size()<8)?ranked.size()-1 : 7)];
    id    = lane_orders[lane][level][$urandom_range(lane_orders[lane][level].size()-1)];
    qty   = shadow.order[book][id].qty;
    if (qty < 2) return add_ahead(lane);
    partials++;
    qty = 1 + $urandom_range(qty - 2);
    shadow.order[book][id].qty -= qty;
    return beat(EV_EXECUTE, book, 0, id, 0, qty);
  endfunction

  // One event of a chain run, kept between the lane's floor and ceiling
  function gob_event_t chain_step(int unsigned lane);
    if (level_count(lane) <= level_floor)
      return ($urandom_range(1) == 0) ? tail_add(lane) : add_ahead(lane);
    if (level_count(lane) >= level_ceiling) return remove_best(lane);
    case ($urandom_range(
        9
    ))
      0, 1, 2: return remove_best(lane);
      3:       return tail_add(lane);
      4:       return push_out(lane);
      5, 6:    return cross_best(lane);
      7:       return partial_exec(lane);
      default: return add_ahead(lane);
    endcase
  endfunction

  // Remove every order of the level at a rank, which frees its lattice point for a new level
  function void clear_rank(int unsigned lane, int rank, ref gob_event_t burst[$]);
    int              level;
    longint unsigned id;
    rank_levels(lane);
    if (rank >= ranked.size() || ranked[rank] == lane_anchor[lane]) return;
    level = ranked[rank];
    while (lane_orders[lane].exists(
        level
    )) begin
      id = lane_orders[lane][level][0];
      forget(lane, level, id);
      shadow.remove(lane_book[lane], id);
      burst.push_back(beat(EV_DELETE, lane_book[lane], 0, id, 0, 0));
    end
  endfunction

  // Whether the lane has a free lattice point at this rank
  function bit rank_free(int unsigned lane, int rank);
    int points[$];
    free_points(lane, rank, rank, points);
    return points.size() > 0;
  endfunction

  // A burst of the chain shape on one lane. The first three patterns are the fixed ones that
  // break a refill chain counted by removals alone, and the fourth mixes every kind.
  function void chain_burst(int unsigned lane, ref gob_event_t burst[$]);
    int run;
    int pattern;
    int rank;
    bit refill;
    burst.delete();

    // Refill a lane that cannot hold a full cache and a ninth level, half of the time, so that
    // a lane also drains further now and then. A lane with far levels behind it is refilled
    // seven times in eight, which keeps views that reach the far levels rare.
    if (level_count(lane) < 9 && level_ceiling >= 10) begin
      refill = (far_tail > 0) ? $urandom_range(7) != 0 : $urandom_range(1) == 0;
      if (refill) begin
        repeat (2 + $urandom_range(
            4
        )) begin
          if (level_count(lane) < level_ceiling) burst.push_back(add_ahead(lane));
        end
        return;
      end
    end

    // A fixed pattern needs a free point at its rank, which a small lattice often lacks, so
    // free one first with DELETEs of that level and send the pattern in a later burst
    pattern = $urandom_range(3);
    rank    = (pattern == 0) ? 3 : 8;
    if (pattern < 2 && level_count(lane) >= 9 && !rank_free(lane, rank)) begin
      clear_rank(lane, rank, burst);
      if (burst.size() > 0) return;
    end
    case (pattern)
      0: begin
        burst.push_back(push_out(lane));
        repeat (4) burst.push_back(drain_step(lane));
      end
      1: begin
        burst.push_back(add_rank(lane, 8, 8, tail_adds));
        repeat (4) burst.push_back(drain_step(lane));
      end
      2: begin
        repeat (2) burst.push_back(drain_step(lane));
        repeat (2) burst.push_back(tail_add(lane));
      end
      default: begin
        run = 4 + $urandom_range(4);
        repeat (run) burst.push_back(chain_step(lane));
      end
    endcase
    if (burst.size() > longest_run) longest_run = burst.size();
  endfunction

  // DELETE of one order of the best level, or an add while the lane is at its floor
  function gob_event_t delete_best(int unsigned lane);
    int              best;
    longint unsigned id;
    rank_levels(lane);
    best = ranked[0];
    if (level_count(lane) <= level_floor || best == lane_anchor[lane]) return add_ahead(lane);
    removals++;
    deletes++;
    id = lane_orders[lane][best][$urandom_range(lane_orders[lane][best].size()-1)];
    forget(lane, best, id);
    shadow.remove(lane_book[lane], id);
    return beat(EV_DELETE, lane_book[lane], 0, id, 0, 0);
  endfunction

  // New level just behind the tail of a full cache, or else the worst free point behind the
  // published levels
  function gob_event_t add_past_tail(int unsigned lane);
    int points[$];
    free_points(lane, 8, 9, points);
    if (points.size() > 0) begin
      tail_adds++;
      return add_at(lane, points[$urandom_range(points.size()-1)]);
    end
    free_points(lane, 5, 7, points);
    if (points.size() > 0) begin
      near_tail_adds++;
      return add_at(lane, points[points.size()-1]);
    end
    return add_ahead(lane);
  endfunction

  // A long run on one lane that cycles through a DELETE of the best, a new level just behind
  // the cache tail and a REPLACE across the best
  function void alternate_burst(int unsigned lane, ref gob_event_t burst[$]);
    int run;
    burst.delete();
    run = 16 + $urandom_range(32);
    for (int step = 0; step < run; step++) begin
      case (step % 3)
        0: burst.push_back(delete_best(lane));
        1: begin
          if (level_count(lane) >= level_ceiling) burst.push_back(delete_best(lane));
          else burst.push_back(add_past_tail(lane));
        end
        default: burst.push_back(cross_best(lane));
      endcase
    end
    if (burst.size() > longest_run) longest_run = burst.size();
  endfunction

  // Far levels on the worse side of a lane's window, one order each
  task setup_far_tail(int unsigned lane);
    longint unsigned id;
    int              offset;
    int              gap;
    gap = WIN_TICKS / 8;
    for (int level = 0; level < far_tail; level++) begin
      if (lane_side[lane] == SIDE_BID) offset = lane_low[lane] - BUCKET_TICKS - gap - 3 * level;
      else offset = lane_high[lane] + BUCKET_TICKS + gap + 3 * level;
      id = new_id();
      shadow.add(lane_book[lane], id, lane_side[lane], price_of(lane, offset), 7);
      env.feed.push_beat(beat(
                         EV_ADD, lane_book[lane], lane_side[lane], id, price_of(lane, offset), 7));
    end
  endtask

  // Place the window so that the whole region lies in it and nothing recenters, then fill
  task setup_lane(int unsigned lane);
    int points[$];
    lattice(lane, points);

    // The best lattice point places the window at the start of the range
    env.feed.push_beat(add_at(lane, points[0]));
    env.feed.push_beat(add_at(lane, points[points.size()-1]));
    lane_anchor[lane] = points[points.size()-1];
    if (far_tail > 0) setup_far_tail(lane);
    points.shuffle();
    foreach (points[index]) begin
      if (level_count(lane) >= level_ceiling) break;
      if (lane_orders[lane].exists(points[index])) continue;
      env.feed.push_beat(add_at(lane, points[index]));
    end
  endtask

  // Lanes: one side of each book, bids on even books, or both sides of each book
  function void make_lanes(int book_count, int sides);
    int region;
    int split;
    region = region_ticks;
    split  = region / 2;
    for (int unsigned book = 0; book < book_count; book++) begin
      for (int side = 0; side < sides; side++) begin
        lane_book.push_back(book);
        if (sides == 1 && far_tail > 0 && book % 2 == SIDE_BID) begin
          // Bids at the top of the range, where the window cannot slide up and far bids fit
          // below it
          lane_side.push_back(SIDE_BID);
          lane_low.push_back(env.model.range_ticks - region);
          lane_high.push_back(env.model.range_ticks - 1);
        end else if (sides == 1) begin
          lane_side.push_back(book % 2);
          lane_low.push_back(0);
          lane_high.push_back(region - 1);
        end else begin
          lane_side.push_back(side);
          lane_low.push_back((side == SIDE_BID) ? 0 : split);
          lane_high.push_back((side == SIDE_BID) ? split - 1 : region - 1);
        end
        lane_anchor.push_back(0);
      end
    end
  endfunction

  // Removal of the best, or an add while the lane is at its floor
  function gob_event_t drain_step(int unsigned lane);
    if (level_count(lane) <= level_floor) return add_ahead(lane);
    return remove_best(lane);
  endfunction

  // One burst that fills the top of a lane, by adds or by moves across the tail, and a run of
  // removals of the best right behind it on the same lane
  function void shaped_burst(int unsigned lane, bit by_moves, ref gob_event_t burst[$]);
    int fill;
    int drain;
    burst.delete();
    fill  = 2 + $urandom_range(6);
    drain = 3 + $urandom_range(5);
    if (fill > longest_run) longest_run = fill;
    if (drain > longest_run) longest_run = drain;

    // Fill ahead of the cache tail
    for (int step = 0; step < fill; step++) begin
      if (level_count(lane) >= level_ceiling) burst.push_back(remove_best(lane));
      else if (by_moves) burst.push_back(move_across(lane));
      else burst.push_back(add_ahead(lane));
    end

    // Drain from the best, with adds right behind a drain after moves now and then
    for (int step = 0; step < drain; step++) burst.push_back(drain_step(lane));
    if (by_moves && $urandom_range(1) == 0) begin
      repeat (1 + $urandom_range(1)) burst.push_back(add_ahead(lane));
    end
  endfunction

  // Whether an order may leave its lane, since the anchor keeps its first order
  function bit removable(int unsigned lane, int offset, longint unsigned id);
    return !(offset == lane_anchor[lane] && id == lane_orders[lane][offset][0]);
  endfunction

  // More orders on a level behind the tail, or a new level there when the lane is short. A level
  // with three orders loses one instead, which keeps runs of removals short of long stacks.
  function gob_event_t order_at_rank(int unsigned lane, int rank);
    int level;
    rank_levels(lane);
    if (rank >= ranked.size()) return add_behind(lane);
    level = ranked[rank];
    if (lane_orders[lane][level].size() >= 3) return stay_at(lane, rank);
    behind_orders++;
    return add_at(lane, level);
  endfunction

  // New level at a free point among the best twelve, or a second or third order on a level past
  // the seventh
  function gob_event_t spread_add(int unsigned lane);
    int points [$];
    int stacked[$];
    free_points(lane, 0, 11, points);
    foreach (ranked[index]) begin
      if (index >= 7 && lane_orders[lane][ranked[index]].size() < 3)
        stacked.push_back(ranked[index]);
    end
    if (stacked.size() > 0 && (points.size() == 0 || $urandom_range(99) < stack_percent)) begin
      return add_at(lane, stacked[$urandom_range(stacked.size()-1)]);
    end
    if (points.size() == 0) return add_behind(lane);
    return add_at(lane, points[$urandom_range(points.size()-1)]);
  endfunction

  // One order off a level that keeps others, by DELETE or full CANCEL
  function gob_event_t stay_at(int unsigned lane, int rank);
    int              level;
    int              last;
    longint unsigned id;
    int unsigned     book;
    int unsigned     qty;
    rank_levels(lane);
    if (rank >= ranked.size()) return add_behind(lane);
    level = ranked[rank];
    last  = lane_orders[lane][level].size() - 1;
    if (last == 0) return order_at_rank(lane, rank);
    book = lane_book[lane];
    id   = lane_orders[lane][level][last];
    qty  = shadow.order[book][id].qty;
    stays++;
    forget(lane, level, id);
    shadow.remove(book, id);
    if ($urandom_range(1) == 0) return beat(EV_CANCEL, book, 0, id, 0, qty);
    return beat(EV_DELETE, book, 0, id, 0, 0);
  endfunction

  // One order off the best, which empties it unless it holds others
  function gob_event_t take_best(int unsigned lane);
    int best;
    rank_levels(lane);
    if (level_count(lane) <= level_floor) return add_ahead(lane);
    best = ranked[0];
    if (lane_orders[lane][best].size() > 1 && $urandom_range(1) == 0) return stay_at(lane, 0);
    return remove_best(lane);
  endfunction

  // Partial EXECUTE or CANCEL of an order at a rank
  function gob_event_t partial_at(int unsigned lane, int rank, bit by_cancel);
    int              level;
    longint unsigned id;
    int unsigned     book;
    int unsigned     qty;
    rank_levels(lane);
    if (rank >= ranked.size()) rank = ranked.size() - 1;
    book  = lane_book[lane];
    level = ranked[rank];
    id    = lane_orders[lane][level][$urandom_range(lane_orders[lane][level].size()-1)];
    qty   = shadow.order[book][id].qty;
    if (qty < 2) return add_ahead(lane);
    qty = 1 + $urandom_range(qty - 2);
    shadow.order[book][id].qty -= qty;
    if (by_cancel) begin
      partial_cancels++;
      return beat(EV_CANCEL, book, 0, id, 0, qty);
    end
    partials++;
    return beat(EV_EXECUTE, book, 0, id, 0, qty);
  endfunction

  // The best, the eighth, the ninth or any of the best ten
  function int mix_rank();
    case ($urandom_range(
        3
    ))
      0:       return 0;
      1:       return 7;
      2:       return 8;
      default: return $urandom_range(9);
    endcase
  endfunction

  // REPLACE of a best order to a new level behind the eighth, or onto a level there
  function gob_event_t best_to_behind(int unsigned lane);
    int              points [$];
    int              from;
    int              target;
    int              deeper;
    longint unsigned id;
    free_points(lane, 8, 15, points);
    if (ranked.size() < 2) return add_ahead(lane);
    from = ranked[0];
    id   = lane_orders[lane][from][$urandom_range(lane_orders[lane][from].size()-1)];
    if (!removable(lane, from, id)) return add_behind(lane);
    if (ranked.size() > 9 && (points.size() == 0 || $urandom_range(2) == 0)) begin
      deeper = ranked.size() - 9;
      target = ranked[8+$urandom_range((deeper<3)?deeper-1 : 2)];
    end else if (points.size() > 0) begin
      target = points[$urandom_range(points.size()-1)];
    end else begin
      return add_behind(lane);
    end
    best_behind++;
    moves++;
    return move_to(lane, from, id, target);
  endfunction

  // A DELETE at the best, the eighth or the ninth with an ADD at the same tick right behind it
  function void tick_pair(int unsigned lane, ref gob_event_t burst[$]);
    int              rank;
    int              level;
    longint unsigned id;
    int unsigned     book;
    rank_levels(lane);
    rank = ($urandom_range(1) == 0) ? 0 : 7 + $urandom_range(1);
    if (rank >= ranked.size()) rank = 0;
    book  = lane_book[lane];
    level = ranked[rank];
    id    = lane_orders[lane][level][lane_orders[lane][level].size()-1];
    if (!removable(lane, level, id)) begin
      burst.push_back(add_at(lane, level));
      return;
    end
    tick_pairs++;
    forget(lane, level, id);
    shadow.remove(book, id);
    burst.push_back(beat(EV_DELETE, book, 0, id, 0, 0));
    burst.push_back(add_at(lane, level));
  endfunction

  // One event of the mixes that go between removals
  function void run_mix(int unsigned lane, ref gob_event_t burst[$]);
    case ($urandom_range(
        9
    ))
      0:       burst.push_back(stay_at(lane, 7 + $urandom_range(1)));
      1:       burst.push_back(add_rank(lane, 8, 8, tail_adds));
      2:       burst.push_back(add_rank(lane, 7, 7, pushes));
      3:       burst.push_back(order_at_rank(lane, 8 + $urandom_range(2)));
      4:       burst.push_back(partial_at(lane, mix_rank(), 0));
      5:       burst.push_back(partial_at(lane, mix_rank(), 1));
      6:       burst.push_back(cross_best(lane));
      7:       burst.push_back(best_to_behind(lane));
      default: tick_pair(lane, burst);
    endcase
  endfunction

  // One or two events of other lanes between two slots of this one
  function void weave(int unsigned lane, ref gob_event_t burst[$]);
    int unsigned other;
    if (lane_book.size() < 2 || $urandom_range(99) >= weave_percent) return;
    repeat (1 + $urandom_range(
        1
    )) begin
      other = $urandom_range(lane_book.size() - 2);
      if (other >= lane) other++;
      burst.push_back(chain_step(other));
      woven++;
    end
  endfunction

  // A run of 6 to 12 removals of the best with mixes between them, after ADDs that leave eight
  // to twelve levels behind the best where the lattice has room
  function void run_burst(int unsigned lane, ref gob_event_t burst[$]);
    int run;
    int target;
    burst.delete();
    run    = 6 + $urandom_range(6);
    target = run + 9;
    if (target > level_ceiling) target = level_ceiling;
    for (int step = 0; step < 24 && level_count(lane) < target; step++) begin
      burst.push_back(spread_add(lane));
    end
    for (int step = 0; step < run; step++) begin
      burst.push_back(take_best(lane));
      if (step == run - 1) break;
      if ($urandom_range(99) < mix_percent) run_mix(lane, burst);
      weave(lane, burst);
    end
    runs++;
    if (burst.size() > longest_run) longest_run = burst.size();
  endfunction

  // Bursts of back-to-back removals of the best and adds near it, with the output ready
  task run_refill(int events, int book_count);
    int         sides;
    int         remaining;
    int         run;
    int         kind;
    int         lane;
    bit         alternate;
    int         points    [$];
    int         report;
    gob_event_t next;
    gob_event_t burst     [$];
    string      shape;
    int         turn_left;
    bit         held_turn;

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 1;
    if (!$value$plusargs("shape=%s", shape)) shape = "mixed";
    if (shape != "mixed" && shape != "add_drain" && shape != "replace_drain" && shape != "chain"
        && shape != "alternate" && shape != "run")
    begin
      tb_error($sformatf("refill: unknown shape %s", shape));
      shape = "mixed";
    end
    if (!$value$plusargs("sides=%d", sides)) sides = 1;
    if (!$value$plusargs("stack=%d", stack_percent)) stack_percent = (shape == "run") ? 35 : 15;
    if (!$value$plusargs("mix=%d", mix_percent)) mix_percent = 60;
    if (!$value$plusargs("weave=%d", weave_percent)) weave_percent = 0;
    if (!$value$plusargs("far_tail=%d", far_tail)) far_tail = 0;
    if (!$value$plusargs("ready_turn=%d", ready_turn)) ready_turn = 0;
    if (!$value$plusargs("ready_low=%d", ready_low)) ready_low = 50;
    if (far_tail > 0 && (!env.far_levels || sides != 1)) begin
      tb_error("refill: +far_tail needs the far store and +sides=1");
      far_tail = 0;
    end
    books = book_count;
    noise = 0;

    // Take the whole window for removal runs where no window moves, so that a sparse side holds
    // levels behind the eighth
    region_ticks = 3 * BUCKET_TICKS;
    if ($value$plusargs("region=%d", region_ticks)) begin
      if (shape != "run" || env.far_levels || region_ticks < BUCKET_TICKS
          || region_ticks > WIN_TICKS) begin
        tb_error($sformatf(
                 "refill: +region=%0d needs run bursts in the no-far build, up to %0d",
                 region_ticks,
                 WIN_TICKS
                 ));
        region_ticks = 3 * BUCKET_TICKS;
      end
    end
    make_lanes(books, sides);
    lattice(0, points);
    level_ceiling = (points.size() < 40) ? points.size() : 40;

    // Leave chain bursts free lattice points among the best nine on a small lattice
    if (shape == "chain" && level_ceiling > int'(points.size()) - 2)
      level_ceiling = points.size() - 2;
    level_floor = level_ceiling / 3;

    // Keep a small lattice within two levels of full in alternating bursts, so that free points lie
    // behind the tail
    if (shape == "alternate" && level_ceiling < 40) level_floor = level_ceiling - 2;

    // Let removal runs drain a lane to three levels, and keep two lattice points free as chains do
    if (shape == "run") begin
      if (level_ceiling > int'(points.size()) - 2) level_ceiling = points.size() - 2;
      if ($value$plusargs("ceiling=%d", level_ceiling)) begin
        if (level_ceiling < 4 || level_ceiling > int'(points.size())) begin
          tb_error($sformatf(
                   "refill: +ceiling=%0d lies outside 4 to %0d", level_ceiling, points.size()));
          level_ceiling = points.size() - 2;
        end
      end
      level_floor = 3;
    end
    if ($value$plusargs("floor=%d", level_floor)) begin
      if (level_floor < 2 || level_floor >= level_ceiling) begin
        tb_error($sformatf(
                 "refill: +floor=%0d lies outside 2 to %0d", level_floor, level_ceiling - 1));
        level_floor = level_ceiling / 3;
      end
    end
    $display("refill: %0d lanes over %0d books, spacing %0d, %0d to %0d levels per lane, %s bursts",
             lane_book.size(), books, spacing, level_floor, level_ceiling, shape);
    if (far_tail > 0) $display("refill: %0d far levels beyond each lane's window", far_tail);

    program_books(books);
    env.latency.enforce       = 1;
    env.feed.drain_after_both = 1;
    foreach (lane_book[index]) setup_lane(index);
    env.feed.wait_done();

    remaining = events;
    report    = events - 2000;
    turn_left = ready_turn;
    held_turn = 0;
    while (remaining > 0) begin
      // Switch between a ready output, checked on the direct path once it has drained, and
      // random backpressure
      if (ready_turn > 0 && turn_left <= 0) begin
        held_turn = !held_turn;
        if (held_turn) begin
          env.feed.push_ready(ready_low);
          turns_held++;
        end else begin
          env.feed.push_ready(100);
          env.feed.push_drain();
        end
        turn_left = ready_turn;
      end

      // Fill a lane and drain it at once, when a shape is asked for
      if (shape != "mixed") begin
        lane = $urandom_range(lane_book.size() - 1);
        if (shape == "chain") chain_burst(lane, burst);
        else if (shape == "run") run_burst(lane, burst);
        else if (shape == "alternate") alternate_burst(lane, burst);
        else shaped_burst(lane, shape == "replace_drain", burst);
        turn_left -= burst.size();
        foreach (burst[index]) env.feed.push_beat(burst[index]);
        remaining -= burst.size();
        while (env.feed.items.size() > 24) @(posedge env.vif.clk);
        if (remaining <= report) begin
          $display("refill: %0d beats left, %0d updates", remaining, env.strategy.received);
          report -= 2000;
        end
        continue;
      end

      // Pick a burst: removals of the best with adds among them, adds near the best, or moves
      run       = 1 + $urandom_range(7);
      kind      = $urandom_range(9);
      alternate = lane_book.size() > 1 && $urandom_range(3) == 0;
      lane      = $urandom_range(lane_book.size() - 1);
      if (run > longest_run) longest_run = run;
      for (int step = 0; step < run && remaining > 0; step++) begin
        if (alternate) lane = (lane + 1) % lane_book.size();
        if (level_count(lane) <= level_floor) next = add_ahead(lane);
        else if (level_count(lane) >= level_ceiling && kind >= 5) next = remove_best(lane);
        else if (kind < 5) begin
          // Removals, with an add ahead of or behind the tail now and then
          case ($urandom_range(
              5
          ))
            0:       next = add_ahead(lane);
            1:       next = add_behind(lane);
            default: next = remove_best(lane);
          endcase
        end else if (kind < 8) begin
          next = ($urandom_range(3) == 0) ? add_behind(lane) : add_ahead(lane);
        end else begin
          next = move_across(lane);
        end
        env.feed.push_beat(next);
        remaining--;
        turn_left--;
      end

      // Keep the feed full so that beats leave back to back
      while (env.feed.items.size() > 24) @(posedge env.vif.clk);
      if (remaining <= report) begin
        $display("refill: %0d beats left, %0d updates", remaining, env.strategy.received);
        report -= 2000;
      end
    end
    if (held_turn) begin
      env.feed.push_ready(100);
      env.feed.push_drain();
    end
    env.feed.wait_done();
    $display(
        "refill: %0d removals of the best, %0d adds ahead of the tail, %0d behind it, %0d moves, runs up to %0d",
        removals, adds_ahead, adds_behind, moves, longest_run);
    if (shape == "chain") begin
      $display(
          "refill: %0d adds that push the eighth out, %0d new eighth or ninth levels, %0d REPLACEs across the best, %0d partial EXECUTEs",
          pushes, tail_adds, crossings, partials);
    end
    if (shape == "alternate") begin
      $display(
          "refill: %0d DELETEs of the best, %0d new levels behind a full cache, %0d behind the fifth, %0d REPLACEs across the best",
          deletes, tail_adds, near_tail_adds, crossings);
    end
    if (shape == "run") begin
      $display(
          "refill: %0d runs, %0d orders off levels that stay, %0d orders and %0d new levels behind the eighth, %0d new eighth levels",
          runs, stays, behind_orders, tail_adds, pushes);
      $display(
          "refill: %0d partial EXECUTEs, %0d partial CANCELs, %0d REPLACEs across the best, %0d of the best behind the eighth, %0d same-tick pairs, %0d beats of other lanes",
          partials, partial_cancels, crossings, best_behind, tick_pairs, woven);
    end
    if (ready_turn > 0) begin
      $display("refill: %0d turns of %0d beats with the output ready %0d%% of the time",
               turns_held, ready_turn, ready_low);
    end
  endtask

endclass
