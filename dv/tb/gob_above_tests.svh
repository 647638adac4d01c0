// Far levels above the window

class gob_above_tests extends gob_tests;

  // Lane phases
  typedef enum int {
    PHASE_BUILD = 0,
    PHASE_FAR   = 1,
    PHASE_DRAIN = 2
  } gob_phase_e;

  // One lane is one book side, with its home offset, lattice spacing and phase
  int unsigned     lane_book                     [$];
  bit              lane_side                     [$];
  int              lane_home                     [$];
  int              lane_spacing                  [$];
  int              lane_levels                   [$];
  int              lane_far_target               [$];
  int              lane_far_made                 [$];
  int              lane_floor                    [$];
  gob_phase_e      lane_phase                    [$];
  longint unsigned lane_moved                    [$];

  // Orders of each lane by offset from the book's base
  longint unsigned lane_orders[int unsigned][int]    [$];
  int              book_base[int unsigned];

  // Traffic shape
  int unsigned     turn_beats;
  int unsigned     ready_low;
  int unsigned     armed_percent;
  int unsigned     sparse_percent;
  int unsigned     weave_percent;
  int unsigned     spacing_only;
  int unsigned     levels_min;
  int unsigned     far_max;

  // Events sent, by kind
  longint          far_adds;
  longint          window_adds;
  longint          deletes;
  longint          cancels;
  longint          executes;
  longint          partials;
  longint          into_window;
  longint          back_out;
  longint          episodes;
  longint          emptied;
  longint          sparse_bursts;
  longint          woven_bursts;
  longint          solid_bursts;
  longint          armed_turns;
  longint          random_turns;
  int              longest_far;

  function new(gob_env env);
    super.new(env);
    turn_beats     = 1000;
    ready_low      = 60;
    armed_percent  = 40;
    sparse_percent = 25;
    weave_percent  = 35;
    spacing_only   = 0;
    levels_min     = 5;
    far_max        = 14;
  endfunction

  function void read_options();
    void'($value$plusargs("turn=%d", turn_beats));
    void'($value$plusargs("ready_low=%d", ready_low));
    void'($value$plusargs("armed_percent=%d", armed_percent));
    void'($value$plusargs("sparse_percent=%d", sparse_percent));
    void'($value$plusargs("weave_percent=%d", weave_percent));
    void'($value$plusargs("spacing=%d", spacing_only));
    void'($value$plusargs("levels_min=%d", levels_min));
    void'($value$plusargs("far_max=%d", far_max));

    // Allow the held views of a turn's end to wait for the far pulls of every book, which can
    // take some thousands of cycles at the make pnr size
    if (env.feed.drain_limit < 20000) env.feed.drain_limit = 20000;
    void'($value$plusargs("drain_limit=%d", env.feed.drain_limit));
    if (levels_min < 1 || levels_min > 12) levels_min = 5;
    if (far_max < 1) far_max = 1;
  endfunction

  function bit better(bit side, int offset, int than);
    return (side == SIDE_BID) ? offset > than : offset < than;
  endfunction

  function int level_count(int unsigned lane);
    return lane_orders.exists(lane) ? lane_orders[lane].num() : 0;
  endfunction

  // Levels of a lane, best first
  function void rank_levels(int unsigned lane, ref int ranked[$]);
    int offset;
    ranked.delete();
    if (level_count(lane) == 0) return;
    if (lane_side[lane] == SIDE_BID) begin
      void'(lane_orders[lane].last(offset));
      do ranked.push_back(offset); while (lane_orders[lane].prev(offset));
    end else begin
      void'(lane_orders[lane].first(offset));
      do ranked.push_back(offset); while (lane_orders[lane].next(offset));
    end
  endfunction

  // Better end of the side's window as the model holds it, or as far as any window can reach
  function int window_edge(int unsigned lane);
    int unsigned key;
    int          reach;
    int          ranked[$];
    key = lane_book[lane] * 2 + lane_side[lane];
    if (env.model.win_start.exists(
            key
        ) && env.model.win_start[key].size() > 0 && !env.model.win_lost.exists(
            key
        )) begin
      reach = int'(env.model.win_start[key][0]);
      foreach (env.model.win_start[key][index]) begin
        if (lane_side[lane] == SIDE_BID && int'(env.model.win_start[key][index]) > reach)
          reach = env.model.win_start[key][index];
        if (lane_side[lane] == SIDE_ASK && int'(env.model.win_start[key][index]) < reach)
          reach = env.model.win_start[key][index];
      end
      return (lane_side[lane] == SIDE_BID) ? reach + WIN_TICKS - 1 : reach;
    end
    rank_levels(lane, ranked);
    if (ranked.size() == 0) return lane_home[lane];
    return (lane_side[lane] == SIDE_BID) ? ranked[0] + WIN_TICKS - 1 : ranked[0] - WIN_TICKS + 1;
  endfunction

  // Offset of lattice point k of the lane's window levels
  function int lattice(int unsigned lane, int point);
    return (lane_side[lane] == SIDE_BID) ? lane_home[lane] - point * lane_spacing[lane] :
        lane_home[lane] + point * lane_spacing[lane];
  endfunction

  function bit in_range(int offset);
    return offset >= 0 && offset < RANGE_TICKS;
  endfunction

  function gob_event_t add_order(int unsigned lane, int offset);
    longint unsigned id;
    int unsigned     qty;
    id  = new_id();
    qty = 1 + $urandom_range(499);
    shadow.add(lane_book[lane], id, lane_side[lane], book_base[lane_book[lane]] + offset, qty);
    lane_orders[lane][offset].push_back(id);
    return beat(
        EV_ADD, lane_book[lane], lane_side[lane], id, book_base[lane_book[lane]] + offset, qty
    );
  endfunction

  function void forget(int unsigned lane, int offset, longint unsigned id);
    foreach (lane_orders[lane][offset][index]) begin
      if (lane_orders[lane][offset][index] == id) begin
        lane_orders[lane][offset].delete(index);
        break;
      end
    end
    if (lane_orders[lane][offset].size() == 0) lane_orders[lane].delete(offset);
  endfunction

  // Start a new episode: spacing, window levels, far burst size and how far to drain
  function void new_episode(int unsigned lane);
    int spacings[4] = '{1, 3, 16, 17};
    int draw;
    lane_spacing[lane] = (spacing_only > 0) ? spacing_only : spacings[$urandom_range(3)];
    lane_levels[lane]  = levels_min + $urandom_range(12 - levels_min);
    draw               = $urandom_range(9);
    if (draw < 4) lane_far_target[lane] = 1 + $urandom_range(1);
    else if (draw < 7) lane_far_target[lane] = 3 + $urandom_range(5);
    else lane_far_target[lane] = 9 + $urandom_range(5);
    if (lane_far_target[lane] > int'(far_max)) lane_far_target[lane] = far_max;
    lane_far_made[lane] = 0;
    lane_floor[lane]    = $urandom_range(2);
    lane_phase[lane]    = PHASE_BUILD;
    lane_home[lane] += (int'($urandom_range(4)) - 2) * BUCKET_TICKS;
    if (lane_home[lane] < 3000) lane_home[lane] = 3000;
    if (lane_home[lane] > RANGE_TICKS - 3000) lane_home[lane] = RANGE_TICKS - 3000;
    episodes++;
  endfunction

  // Fill the window lattice from the home offset, now and then stacking a second order
  function gob_event_t build_step(int unsigned lane);
    int ranked[$];
    rank_levels(lane, ranked);
    if (ranked.size() > 0 && $urandom_range(4) == 0) begin
      window_adds++;
      return add_order(lane, ranked[$urandom_range(ranked.size()-1)]);
    end
    for (int point = 0; point < lane_levels[lane]; point++) begin
      if (!lane_orders.exists(lane) || !lane_orders[lane].exists(lattice(lane, point))) begin
        window_adds++;
        return add_order(lane, lattice(lane, point));
      end
    end
    lane_phase[lane] = PHASE_FAR;
    return far_step(lane);
  endfunction

  // Offset of a new far level beyond the window's better end, beyond the best in most cases and
  // between the end and the best otherwise
  function int far_offset(int unsigned lane);
    int ranked[$];
    int reach;
    int best;
    int gaps[6] = '{1, 3, 16, 17, 40, 64};
    int step;
    int offset;
    reach = window_edge(lane);
    rank_levels(lane, ranked);
    best = (ranked.size() > 0) ? ranked[0] : reach;
    if (!better(lane_side[lane], best, reach)) begin
      step   = (lane_far_made[lane] == 0) ? int'($urandom_range(150)) : gaps[$urandom_range(5)];
      offset = (lane_side[lane] == SIDE_BID) ? reach + 1 + step : reach - 1 - step;
    end else if ($urandom_range(9) < 7) begin
      step   = gaps[$urandom_range(5)] + ((gaps[$urandom_range(5)] == 64) ? $urandom_range(63) : 0);
      offset = (lane_side[lane] == SIDE_BID) ? best + step : best - step;
    end else begin
      step = 1 +
          $urandom_range((lane_side[lane] == SIDE_BID) ? best - reach - 1 : reach - best - 1);
      offset = (lane_side[lane] == SIDE_BID) ? reach + step : reach - step;
    end
    return offset;
  endfunction

  function gob_event_t far_step(int unsigned lane);
    int offset;
    offset = far_offset(lane);
    if (lane_far_made[lane] >= lane_far_target[lane] || !in_range(offset)) begin
      lane_phase[lane] = PHASE_DRAIN;
      return drain_step(lane);
    end
    lane_far_made[lane]++;
    if (lane_far_made[lane] > longest_far) longest_far = lane_far_made[lane];
    far_adds++;
    return add_order(lane, offset);
  endfunction

  // Take an order off a level, by DELETE, CANCEL or EXECUTE, whole or in part
  function gob_event_t reduce(int unsigned lane, int offset, int etype, bit whole);
    longint unsigned id;
    int unsigned     qty;
    int unsigned     left;
    id   = lane_orders[lane][offset][$urandom_range(lane_orders[lane][offset].size()-1)];
    left = shadow.order[lane_book[lane]][id].qty;
    if (etype == EV_DELETE) begin
      deletes++;
      shadow.remove(lane_book[lane], id);
      forget(lane, offset, id);
      return beat(EV_DELETE, lane_book[lane], 0, id, 0, 0);
    end
    if (whole || left == 1) qty = left;
    else qty = 1 + $urandom_range(left - 2);
    if (qty == left) begin
      shadow.remove(lane_book[lane], id);
      forget(lane, offset, id);
    end else begin
      shadow.order[lane_book[lane]][id].qty = left - qty;
      partials++;
    end
    if (etype == EV_CANCEL) cancels++;
    else executes++;
    return beat(etype, lane_book[lane], 0, id, 0, qty);
  endfunction

  // Move an order to another offset of its lane
  function gob_event_t move_order(int unsigned lane, int from, longint unsigned id, int offset);
    int unsigned qty;
    qty = 1 + $urandom_range(499);
    forget(lane, from, id);
    shadow.order[lane_book[lane]][id].price = book_base[lane_book[lane]] + offset;
    shadow.order[lane_book[lane]][id].qty   = qty;
    lane_orders[lane][offset].push_back(id);
    return beat(EV_REPLACE, lane_book[lane], 0, id, book_base[lane_book[lane]] + offset, qty);
  endfunction

  // Remove from the best down, with partial CANCELs and REPLACEs into the window and back out
  function gob_event_t drain_step(int unsigned lane);
    int              ranked [$];
    int              offset;
    int              draw;
    int              target;
    longint unsigned id;
    rank_levels(lane, ranked);
    if (ranked.size() <= lane_floor[lane]) begin
      if (ranked.size() == 0) emptied++;
      new_episode(lane);
      return build_step(lane);
    end
    draw = $urandom_range(99);
    if (draw < 75 || ranked.size() == 1) offset = ranked[0];
    else if (draw < 90) offset = ranked[1];
    else offset = ranked[$urandom_range(ranked.size()-1)];

    draw = $urandom_range(99);
    if (draw < 28) return reduce(lane, offset, EV_DELETE, 1);
    if (draw < 42) return reduce(lane, offset, EV_CANCEL, 1);
    if (draw < 56) return reduce(lane, offset, EV_EXECUTE, 1);
    if (draw < 68) return reduce(lane, offset, EV_CANCEL, 0);
    if (draw < 73) return reduce(lane, offset, EV_EXECUTE, 0);

    // Into the window, onto a lattice point
    if (draw < 88) begin
      id     = lane_orders[lane][offset][$urandom_range(lane_orders[lane][offset].size()-1)];
      target = lattice(lane, $urandom_range(lane_levels[lane] + 1));
      if (!in_range(target)) return reduce(lane, offset, EV_DELETE, 1);
      into_window++;
      lane_moved[lane] = id;
      return move_order(lane, offset, id, target);
    end

    // Back out beyond the better end, the order last moved in when it still rests in the window
    target = far_offset(lane);
    if (!in_range(target)) return reduce(lane, offset, EV_DELETE, 1);
    foreach (ranked[index]) begin
      foreach (lane_orders[lane][ranked[index]][order]) begin
        if (lane_orders[lane][ranked[index]][order] == lane_moved[lane]) begin
          back_out++;
          lane_moved[lane] = 0;
          return move_order(lane, ranked[index], lane_orders[lane][ranked[index]][order], target);
        end
      end
    end
    offset = ranked[ranked.size()-1];
    id     = lane_orders[lane][offset][0];
    back_out++;
    return move_order(lane, offset, id, target);
  endfunction

  // Next event of a lane by its phase, held to draining while the table is at its cap
  function gob_event_t lane_step(int unsigned lane);
    if (shadow.total >= load_cap && level_count(lane) > 0) return drain_step(lane);
    case (lane_phase[lane])
      PHASE_BUILD: return build_step(lane);
      PHASE_FAR:   return far_step(lane);
      default:     return drain_step(lane);
    endcase
  endfunction

  // Draw distinct books with random bases, each with a bid lane and an ask lane
  task set_up_lanes(int unsigned count);
    bit          taken[int unsigned];
    int unsigned book;
    int          home;
    while (taken.num() < count) begin
      book = $urandom_range(NUM_BOOKS - 1);
      if (taken.exists(book)) continue;
      taken[book]     = 1;
      book_base[book] = int'($urandom_range(80000)) - 40000;
      home            = 3000 + int'($urandom_range(RANGE_TICKS - 6000));
      env.set_directory(locate_of(book), book, 1);
      env.set_base(book, book_base[book]);
      for (int side = 0; side < 2; side++) begin
        lane_book.push_back(book);
        lane_side.push_back(side[0]);
        lane_home.push_back(home + ((side == 0) ? -1 : 1) * int'(1 + $urandom_range(20)));
        lane_spacing.push_back(1);
        lane_levels.push_back(5);
        lane_far_target.push_back(1);
        lane_far_made.push_back(0);
        lane_floor.push_back(0);
        lane_phase.push_back(PHASE_BUILD);
        lane_moved.push_back(0);
        new_episode(lane_book.size() - 1);
      end
      $display("above_random: book %0d base %0d home offset %0d", book, book_base[book], home);
    end
  endtask

  function bit held(int unsigned book);
    return rc_held_book[0] == int'(book) || rc_held_book[1] == int'(book);
  endfunction

  // A random lane, of another book than the one given, passing over books that an engine holds
  // in most cases so that many releases find an empty park queue
  function int unsigned pick_lane(int other_than);
    int unsigned lane;
    for (int tries = 0; tries < 8; tries++) begin
      lane = $urandom_range(lane_book.size() - 1);
      if (int'(lane_book[lane]) == other_than) continue;
      if (held(lane_book[lane]) && $urandom_range(9) < 8) continue;
      return lane;
    end
    do lane = $urandom_range(lane_book.size() - 1); while (int'(lane_book[lane]) == other_than);
    return lane;
  endfunction

  // One burst of a lane: back to back, woven with other lanes' events, or one event every 20 to
  // 60 cycles, alone or followed by one event of another book
  function int push_burst(int unsigned lane, int budget);
    int draw;
    int length;
    int sent;
    int other;
    bit alone;
    draw = $urandom_range(99);
    sent = 0;
    if (draw < int'(sparse_percent)) begin
      sparse_bursts++;
      length = 2 + $urandom_range(6);
      alone  = $urandom_range(9) < 6;
      for (int step = 0; step < length && sent < budget; step++) begin
        env.feed.push_beat(lane_step(lane));
        sent++;
        if (!alone && lane_book.size() > 2 && sent < budget) begin
          other = pick_lane(lane_book[lane]);
          env.feed.push_beat(lane_step(other));
          sent++;
        end
        env.feed.push_idle(20 + $urandom_range(40));
      end
    end else if (draw < int'(sparse_percent + weave_percent) && lane_book.size() > 2) begin
      woven_bursts++;
      length = 2 + $urandom_range(10);
      for (int step = 0; step < length && sent < budget; step++) begin
        env.feed.push_beat(lane_step(lane));
        sent++;
        repeat (1 + $urandom_range(
            1
        )) begin
          if (sent >= budget) break;
          other = pick_lane(lane_book[lane]);
          env.feed.push_beat(lane_step(other));
          sent++;
        end
      end
    end else begin
      solid_bursts++;
      length = 1 + $urandom_range(11);
      for (int step = 0; step < length && sent < budget; step++) begin
        env.feed.push_beat(lane_step(lane));
        sent++;
      end
    end
    return sent;
  endfunction

  task run_above_random(int events, int book_count);
    int remaining;
    int turn_left;
    int report;
    int ready;

    noise = 1;
    read_options();
    if (!env.far_levels) tb_error("above_random: needs the far store");
    if (book_count < 2) book_count = 2;
    books                     = book_count;

    // Check the direct path wherever the specification fixes it, and keep each window until its
    // book is claimed
    env.latency.enforce       = 1;
    env.latency.quiet         = 1;
    env.feed.drain_after_both = 0;
    env.feed.lose_at_claim    = 1;
    env.model.hold_moves      = 1;
    rc_hold_check             = 1;
    set_up_lanes(books);
    $display(
        "above_random: %0d events over %0d books, turns of about %0d beats, output ready in %0d%% of them, else %0d%% to 99%%",
        events, books, turn_beats, armed_percent, ready_low);

    remaining = events;
    turn_left = 0;
    report    = events - 2000;
    while (remaining > 0) begin
      // End each turn with the output ready and drained, so that every recentering has ended
      // and the windows settle, then keep it ready or make it ready at random
      if (turn_left <= 0) begin
        env.feed.push_ready(100);
        env.feed.push_drain();
        if ($urandom_range(99) < armed_percent) begin
          armed_turns++;
        end else begin
          ready = ready_low + $urandom_range(99 - ready_low);
          env.feed.push_ready(ready);
          random_turns++;
        end
        turn_left = turn_beats / 2 + $urandom_range(turn_beats);
      end

      // Send a burst and keep the feed a few beats ahead
      begin
        int sent;
        sent = push_burst(pick_lane(-1), remaining);
        remaining -= sent;
        turn_left -= sent;
      end
      while (env.feed.items.size() > 6) @(posedge env.vif.clk);
      if (remaining <= report) begin
        $display("above_random: %0d beats left, %0d updates, %0d orders live, %0d claims busy",
                 remaining, env.strategy.received, shadow.total, rc_busy);
        report -= 2000;
      end
    end
    env.feed.push_ready(100);
    env.feed.wait_done();
    $display(
        "above_random: %0d episodes, %0d far ADDs (bursts up to %0d), %0d window ADDs, %0d sides emptied",
        episodes, far_adds, longest_far, window_adds, emptied);
    $display(
        "above_random: %0d DELETEs, %0d CANCELs, %0d EXECUTEs (%0d partial), %0d REPLACEs into the window, %0d back out",
        deletes, cancels, executes, partials, into_window, back_out);
    $display(
        "above_random: %0d bursts back to back, %0d woven, %0d sparse; %0d turns ready, %0d at random",
        solid_bursts, woven_bursts, sparse_bursts, armed_turns, random_turns);
    $display("above_random: windows taken back at %0d releases, left to the end of the turn at %0d",
             env.feed.releases_kept, env.feed.releases_lost);
  endtask

endclass
