// Gairdner-OBE reference model

package gob_ref_model_pkg;

  import gob_pkg::*;

  // One live order
  typedef struct {
    bit          side;
    int          price;
    int unsigned qty;
  } gob_model_order_t;

  // One publication of a book side
  typedef struct {
    gob_view_t       view;
    logic [1:0]      state;
    int unsigned     seq;
    longint unsigned timestamp;
    int unsigned     locate;
    longint          index;
    bit              far_possible;
    bit              may_wait;
    int              window;
  } gob_model_record_t;

  // One expected exception-queue entry
  typedef struct {
    gob_exc_e        reason;
    int unsigned     locate;
    int unsigned     book;
    longint unsigned order_id;
    int unsigned     seq;
    longint          index;
  } gob_model_exc_t;

  // What one accepted beat did
  typedef struct {
    longint      index;
    bit          tracked;
    int unsigned book;
    bit          gap;
    bit [1:0]    view_changed;
    bit [1:0]    published;
    bit          state_changed;
    bit          replace;
    bit          building;
    bit          recenter;
    bit          jump;
    gob_exc_e    exc;
  } gob_model_result_t;

  // Recentering that an event needs
  typedef enum int {
    RECENTER_NONE  = 0,
    RECENTER_SLIDE = 1,
    RECENTER_JUMP  = 2
  } gob_recenter_e;

  // Stale causes, numbered as the bits of BOOK_CAUSES
  typedef enum int {
    CAUSE_PRICE_RANGE    = 0,
    CAUSE_LEVEL_OVERFLOW = 1,
    CAUSE_FAR_FULL       = 2,
    CAUSE_COMMAND        = 3,
    CAUSE_ENGINE         = 4,
    CAUSE_LOCATE         = 5
  } gob_cause_e;

  // One way in which a side's window may have moved at an event
  typedef struct {
    int unsigned   start;
    gob_recenter_e kind;
  } gob_window_move_t;

  // Directory write outcomes
  typedef enum int {
    DIR_TAKEN   = 0,
    DIR_REFUSED = 1
  } gob_dir_outcome_e;

  class gob_ref_model;

    // Build sizes and options
    int unsigned             num_books;
    int unsigned             win_ticks;
    int unsigned             range_ticks;
    int unsigned             topn_levels;
    int unsigned             dir_locates;
    int unsigned             table_entries;
    bit                      far_levels;

    // Configuration
    int unsigned             directory[int unsigned];
    int unsigned             base[int unsigned];
    int unsigned             book_locate[int unsigned];
    int unsigned             last_locate[int unsigned];

    // Books, orders and levels
    logic              [1:0] book_state[int unsigned];
    bit                      stale_flag[int unsigned];
    int unsigned             epoch[int unsigned];
    gob_model_order_t        orders[int unsigned][longint unsigned];
    gob_level_t              levels[int unsigned][int unsigned];
    int unsigned             live_orders;
    int unsigned             level_total;

    // Orders hashed under a locate that their book no longer has
    bit                      old_orders[int unsigned][longint unsigned];

    // Windows that each side may have by the recentering rules, the moves of the last event of
    // each side, and sides whose window is lost because a recentering may have run on a later
    // state than the one that needed it
    int unsigned             win_start[int unsigned]                        [$];
    gob_window_move_t        win_moves[int unsigned]                        [$];
    bit                      win_lost[int unsigned];

    // Keep the windows of a side that needs a recentering until the testbench sees its book
    // claimed, because a trigger that waits for an engine leaves the window where it was
    bit                      hold_moves;

    // Books claimed by an engine since the windows last settled, whose events may wait in a park
    // queue for a time that the model cannot know
    bit                      claimed[int unsigned];

    // Sides that may have held a far level since reset, and whether any side may have. Only such
    // a side can wait for a late far pull.
    bit                      far_possible[int unsigned];
    bit                      far_seen;

    // Whether any view since reset had a level outside the window that its side held at its
    // event, which only then may wait for a late far pull
    bit                      wait_seen;

    // Recentering seen by the testbench: events that may have needed one, windows lost, and the
    // slides and jumps that the counters confirmed
    longint                  recenter_events;
    longint                  windows_lost;
    longint                  slides_confirmed;
    longint                  jumps_confirmed;

    // Views and publications, keyed by book * 2 + side
    gob_view_t               view[int unsigned];
    gob_model_record_t       records[int unsigned]                          [$];
    gob_model_record_t       history[int unsigned]                          [$];

    // Sequence check, and the beats that revealed a gap
    bit                      have_seq;
    int unsigned             expect_seq;
    longint                  gap_beats                                  [$];

    // Exceptions and counters, and the design's hash-dependent decisions
    gob_model_exc_t          exceptions                                 [$];
    longint                  counters[string];
    int unsigned             book_applied[int unsigned];
    int unsigned             book_rejected[int unsigned];
    int unsigned             book_updates[int unsigned];
    bit                [5:0] book_causes[int unsigned];
    bit                [5:0] book_causes_stale[int unsigned];
    bit                      table_full_seq[int unsigned];
    bit                      far_full_seq[int unsigned];
    longint                  event_index;
    int                      errors;
    string                   last_error;

    function new(int unsigned topn_levels = TOPN_PUB, bit far_levels = 1);
      this.num_books     = NUM_BOOKS;
      this.win_ticks     = WIN_TICKS;
      this.topn_levels   = topn_levels;
      this.dir_locates   = DIR_LOCATES;
      this.table_entries = ORD_ENTRIES;
      this.far_levels    = far_levels;
      this.range_ticks   = far_levels ? RANGE_TICKS : WIN_TICKS;
      reset();
    endfunction

    // Return to the state after reset and the init walk
    function void reset();
      directory.delete();
      base.delete();
      book_locate.delete();
      last_locate.delete();
      book_state.delete();
      stale_flag.delete();
      epoch.delete();
      orders.delete();
      levels.delete();
      old_orders.delete();
      win_start.delete();
      win_moves.delete();
      win_lost.delete();
      claimed.delete();
      far_possible.delete();
      far_seen         = 0;
      wait_seen        = 0;
      recenter_events  = 0;
      windows_lost     = 0;
      slides_confirmed = 0;
      jumps_confirmed  = 0;
      view.delete();
      records.delete();
      history.delete();
      gap_beats.delete();
      exceptions.delete();
      counters.delete();
      book_applied.delete();
      book_rejected.delete();
      book_updates.delete();
      book_causes.delete();
      book_causes_stale.delete();
      live_orders = 0;
      level_total = 0;
      have_seq    = 0;
      expect_seq  = 0;
      event_index = 0;
      errors      = 0;
    endfunction

    // Stale causes; a BUILDING book keeps the cause for its LIVE. A cause on a STALE book marks
    // nothing, and BOOK_CAUSES may or may not record it.
    function bit stale_cause(int unsigned book, gob_cause_e cause);
      if (state_of(book) == ST_BUILDING) begin
        stale_flag[book]  = 1;
        book_causes[book] = causes_of(book) | (6'd1 << cause);
        return 0;
      end
      if (state_of(book) == ST_STALE) begin
        book_causes_stale[book] = stale_causes_of(book) | (6'd1 << cause);
        return 0;
      end
      book_state[book]  = ST_STALE;
      book_causes[book] = causes_of(book) | (6'd1 << cause);
      return 1;
    endfunction

    // Causes that marked the book or set its rebuild's flag, and causes that met it STALE
    function bit [5:0] causes_of(int unsigned book);
      return book_causes.exists(book) ? book_causes[book] : '0;
    endfunction

    function bit [5:0] stale_causes_of(int unsigned book);
      return book_causes_stale.exists(book) ? book_causes_stale[book] : '0;
    endfunction

    // Book counters, 0 for a book that saw no event
    function int unsigned applied_of(int unsigned book);
      return book_applied.exists(book) ? book_applied[book] : 0;
    endfunction

    function int unsigned rejected_of(int unsigned book);
      return book_rejected.exists(book) ? book_rejected[book] : 0;
    endfunction

    function int unsigned updates_of(int unsigned book);
      return book_updates.exists(book) ? book_updates[book] : 0;
    endfunction

    // Register side: one valid locate per book
    function gob_dir_outcome_e directory_outcome(int unsigned locate, int unsigned book, bit valid);
      if (!valid || locate >= dir_locates) return DIR_TAKEN;
      if (book_locate.exists(book) && book_locate[book] != locate) return DIR_REFUSED;
      return DIR_TAKEN;
    endfunction

    function gob_dir_outcome_e set_directory(int unsigned locate, int unsigned book, bit valid);
      int unsigned     previous;
      longint unsigned stranded;
      if (directory_outcome(locate, book, valid) == DIR_REFUSED) return DIR_REFUSED;
      if (locate >= dir_locates) return DIR_TAKEN;

      // Unmap the locate from its old book
      if (directory.exists(locate)) begin
        previous = directory[locate];
        if (book_locate.exists(previous) && book_locate[previous] == locate) begin
          book_locate.delete(previous);
        end
        directory.delete(locate);
      end
      if (!valid) return DIR_TAKEN;

      // A new locate for a book strands the orders hashed under the old one
      directory[locate] = book;
      book_locate[book] = locate;
      if (last_locate.exists(book) && last_locate[book] != locate) begin
        if (stale_cause(book, CAUSE_LOCATE)) note_held_state(book);
        if (orders.exists(book) && orders[book].first(stranded)) begin
          do old_orders[book][stranded] = 1; while (orders[book].next(stranded));
        end
      end
      last_locate[book] = locate;
      return DIR_TAKEN;
    endfunction

    function void set_base(int unsigned book, int unsigned price);
      base[book] = price;
    endfunction

    function void mark_stale(int unsigned book);
      if (stale_cause(book, CAUSE_COMMAND)) note_held_state(book);
    endfunction

    // A held update carries the book state of the moment its pulled levels arrive, so a mark
    // with no event gives the latest event of each side a second entry with the new state
    function void note_held_state(int unsigned book);
      gob_model_record_t entry;
      int unsigned       key;
      if (!far_levels) return;
      for (int side = 0; side < 2; side++) begin
        key = book * 2 + side;
        if (!history.exists(key) || history[key].size() == 0) continue;
        entry              = history[key][history[key].size()-1];
        entry.state        = state_of(book);
        entry.far_possible = side_far_possible(book, side[0]);
        history[key].push_back(entry);
      end
    endfunction

    function int unsigned base_of(int unsigned book);
      return base.exists(book) ? base[book] : 0;
    endfunction

    function logic [1:0] state_of(int unsigned book);
      return book_state.exists(book) ? book_state[book] : ST_LIVE;
    endfunction

    function int unsigned epoch_of(int unsigned book);
      return epoch.exists(book) ? epoch[book] : 0;
    endfunction

    function void count(string name, longint amount = 1);
      if (counters.exists(name)) counters[name] += amount;
      else counters[name] = amount;
    endfunction

    function string accept_counter(logic [3:0] etype);
      case (etype)
        EV_ADD:     return "ACC_ADD";
        EV_CANCEL:  return "ACC_CANCEL";
        EV_EXECUTE: return "ACC_EXECUTE";
        EV_DELETE:  return "ACC_DELETE";
        EV_REPLACE: return "ACC_REPLACE";
        EV_CLEAR:   return "ACC_CLEAR";
        EV_LIVE:    return "ACC_LIVE";
        default:    return "ACC_OTHER";
      endcase
    endfunction

    function longint counter(string name);
      return counters.exists(name) ? counters[name] : 0;
    endfunction

    function bit order_live(int unsigned book, longint unsigned order_id);
      return orders.exists(book) && orders[book].exists(order_id);
    endfunction

    function int unsigned side_levels(int unsigned book, bit side);
      int unsigned key;
      key = book * 2 + side;
      return levels.exists(key) ? levels[key].num() : 0;
    endfunction

    // Best levels of one side
    function gob_view_t compute_view(int unsigned book, bit side);
      gob_view_t   result;
      int unsigned key;
      int unsigned offset;
      int unsigned previous;
      int unsigned depth;
      bit          found;

      result = '0;
      key    = book * 2 + side;
      if (!levels.exists(key) || levels[key].num() == 0) return result;

      depth    = 0;
      previous = 0;
      if (side == SIDE_BID) found = levels[key].last(offset);
      else found = levels[key].first(offset);
      while (found && depth < topn_levels) begin
        if (depth == 0) begin
          result.best_price = base_of(book) + offset;
          result.best_qty   = levels[key][offset].qty;
          result.best_count = levels[key][offset].count;
        end else begin
          result.depth[depth-1].distance =
              (side == SIDE_BID) ? previous - offset : offset - previous;
          result.depth[depth-1].qty = levels[key][offset].qty;
          result.depth[depth-1].count = levels[key][offset].count;
        end
        previous = offset;
        depth++;
        if (side == SIDE_BID) found = levels[key].prev(offset);
        else found = levels[key].next(offset);
      end
      result.nlevels = depth;
      return result;
    endfunction

    function gob_view_t view_of(int unsigned book, bit side);
      int unsigned key;
      key = book * 2 + side;
      return view.exists(key) ? view[key] : '0;
    endfunction

    function bit level_exists(int unsigned book, bit side, int unsigned offset);
      int unsigned key;
      key = book * 2 + side;
      return levels.exists(key) && levels[key].exists(offset);
    endfunction

    // Level arithmetic, saturating; returns 1 on overflow
    function bit level_add(int unsigned book, bit side, int unsigned offset, int unsigned qty);
      int unsigned     key;
      gob_level_t      level;
      longint unsigned sum_qty;
      int unsigned     sum_count;
      bit              overflow;

      key   = book * 2 + side;
      level = '0;
      if (level_exists(book, side, offset)) level = levels[key][offset];
      else level_total++;

      overflow  = 0;
      sum_qty   = longint'(level.qty) + longint'(qty);
      sum_count = int'(level.count) + 1;
      if (sum_qty > 64'hFFFF_FFFF) begin
        sum_qty  = 64'hFFFF_FFFF;
        overflow = 1;
      end
      if (sum_count > 32'hFFFF) begin
        sum_count = 32'hFFFF;
        overflow  = 1;
      end
      level.qty = sum_qty[31:0];
      level.count = sum_count[15:0];
      levels[key][offset] = level;
      return overflow;
    endfunction

    function void level_sub(int unsigned book, bit side, int unsigned offset, int unsigned qty,
                            bit remove_order);
      int unsigned key;
      gob_level_t  level;

      key   = book * 2 + side;
      level = '0;
      if (level_exists(book, side, offset)) level = levels[key][offset];

      level.qty = (level.qty > qty) ? level.qty - qty : 0;
      if (remove_order && level.count > 0) level.count = level.count - 1;

      // Drop an empty level, which is held as qty 0 and count 0
      if (level.count == 0) begin
        if (level_exists(book, side, offset)) begin
          levels[key].delete(offset);
          level_total--;
        end
      end else begin
        levels[key][offset] = level;
      end
    endfunction

    // Window placed around a side's best level, clamped to the range
    function int unsigned placed_window(bit side, int unsigned best);
      int bucket_ticks;
      int start;
      bucket_ticks = win_ticks / WIN_BUCKETS;
      start = (best / bucket_ticks) * bucket_ticks - ((side == SIDE_BID) ? 2 : 1) * bucket_ticks;
      if (start < 0) start = 0;
      if (start > int'(range_ticks - win_ticks)) start = range_ticks - win_ticks;
      return start;
    endfunction

    // Windows in which the best needs no recentering, which is where every side rests once its
    // recentering has ended
    function void resting_windows(bit side, int unsigned best, ref int unsigned starts[$]);
      int bucket_ticks;
      int start;
      int position;
      starts.delete();
      bucket_ticks = win_ticks / WIN_BUCKETS;
      for (int back = 0; back < WIN_BUCKETS; back++) begin
        start = int'(best / bucket_ticks) * bucket_ticks - back * bucket_ticks;
        if (start < 0 || start > int'(range_ticks - win_ticks)) continue;
        position = back;
        if (position == 1 || position == 2 || (position == 0 && start == 0)
            || (position == WIN_BUCKETS - 1 && start == int'(range_ticks - win_ticks))) begin
          starts.push_back(start);
        end
      end
    endfunction

    function bit best_offset(int unsigned book, bit side, output int unsigned best);
      int unsigned key;
      key  = book * 2 + side;
      best = 0;
      if (!levels.exists(key) || levels[key].num() == 0) return 0;
      if (side == SIDE_BID) return levels[key].last(best);
      return levels[key].first(best);
    endfunction

    function void add_start(int unsigned key, int unsigned start);
      for (int index = 0; index < win_start[key].size(); index++) begin
        if (win_start[key][index] == start) return;
      end
      win_start[key].push_back(start);
    endfunction

    // Follow the recentering rules after an event on a side, for every window the side may have,
    // and say which recentering the event may need (a jump above a slide)
    function gob_recenter_e track_window(int unsigned book, bit side, bit was_empty);
      int unsigned      key;
      int unsigned      best;
      int unsigned      bucket_ticks;
      int unsigned      position;
      int unsigned      candidates   [$];
      gob_window_move_t move;
      gob_recenter_e    outcome;

      key = book * 2 + side;
      if (win_moves.exists(key)) win_moves.delete(key);
      if (!far_levels || !best_offset(book, side, best)) return RECENTER_NONE;

      // The first level of an empty side places the window at no cost
      if (was_empty || !win_start.exists(key) || win_start[key].size() == 0) begin
        win_start[key] = '{placed_window(side, best)};
        if (win_lost.exists(key)) win_lost.delete(key);
        return RECENTER_NONE;
      end

      // A lost window may need a recentering at any event
      if (win_lost.exists(key)) return RECENTER_JUMP;

      // Jump when the best lies outside, slide when it sits in an outer bucket. A jump places
      // the window as the first level of an empty side does.
      bucket_ticks = win_ticks / WIN_BUCKETS;
      candidates   = win_start[key];
      outcome      = RECENTER_NONE;
      win_start[key].delete();
      foreach (candidates[index]) begin
        move.start = candidates[index];
        move.kind  = RECENTER_NONE;
        if (best < candidates[index] || best >= candidates[index] + win_ticks) begin
          move.kind  = RECENTER_JUMP;
          move.start = placed_window(side, best);
          win_moves[key].push_back(move);
          add_start(key, move.start);
          outcome = RECENTER_JUMP;
          continue;
        end
        position = (best - candidates[index]) / bucket_ticks;
        if (position == WIN_BUCKETS - 1 && candidates[index] + win_ticks < range_ticks) begin
          move.start = candidates[index] + bucket_ticks;
          move.kind  = RECENTER_SLIDE;
        end else if (position == 0 && candidates[index] > 0) begin
          move.start = candidates[index] - bucket_ticks;
          move.kind  = RECENTER_SLIDE;
        end
        if (move.kind == RECENTER_SLIDE && outcome == RECENTER_NONE) outcome = RECENTER_SLIDE;
        win_moves[key].push_back(move);
        add_start(key, move.start);
      end
      if (hold_moves && outcome != RECENTER_NONE) win_start[key] = candidates;
      return outcome;
    endfunction

    // A late far pull may hold the view of an event only when a level of that view lies outside
    // the window that the side holds as the event is applied. The first level of an empty side
    // places the window at the event itself, while a slide or jump that the event needs moves it
    // only afterwards, so this is called before the move. Where the model keeps several windows,
    // a level outside any of them counts, and a lost window keeps the old mark of the side.
    function bit view_may_wait(int unsigned book, bit side, bit was_empty);
      int unsigned key;
      int unsigned best;
      int unsigned offset;
      int unsigned starts [$];
      int unsigned depth;
      bit          found;

      key = book * 2 + side;
      if (!far_levels || !best_offset(book, side, best)) return 0;
      if (win_lost.exists(key)) return 1;
      if (was_empty || !win_start.exists(key) || win_start[key].size() == 0) begin
        starts = '{placed_window(side, best)};
      end else begin
        starts = win_start[key];
      end

      // Walk the levels of the view, best first
      depth  = 0;
      offset = best;
      found  = 1;
      while (found && depth < topn_levels) begin
        foreach (starts[index]) begin
          if (offset < starts[index] || offset >= starts[index] + win_ticks) return 1;
        end
        depth++;
        if (side == SIDE_BID) found = levels[key].prev(offset);
        else found = levels[key].next(offset);
      end
      return 0;
    endfunction

    // Start of the window that the side holds at an event, -1 when lost or when several may hold
    function int event_window(int unsigned book, bit side, bit was_empty);
      int unsigned key;
      int unsigned best;
      key = book * 2 + side;
      if (!far_levels || !best_offset(book, side, best) || win_lost.exists(key)) return -1;
      if (was_empty || !win_start.exists(key) || win_start[key].size() == 0) begin
        return placed_window(side, best);
      end
      return (win_start[key].size() == 1) ? int'(win_start[key][0]) : -1;
    endfunction

    // Mark a side that holds a level outside one of the windows it may have, or whose window is
    // lost. The mark stays when the side empties, because a pull asked for before can still be
    // merged and publish the side again.
    function void note_far(int unsigned key);
      int unsigned lowest;
      int unsigned highest;
      bit          outside;
      if (!far_levels || !levels.exists(key) || levels[key].num() == 0) return;
      void'(levels[key].first(lowest));
      void'(levels[key].last(highest));
      outside = win_lost.exists(key) || !win_start.exists(key) || win_start[key].size() == 0;
      if (win_start.exists(key)) begin
        foreach (win_start[key][index]) begin
          if (lowest < win_start[key][index] || highest >= win_start[key][index] + win_ticks) begin
            outside = 1;
          end
        end
      end
      if (outside) begin
        far_possible[key] = 1;
        far_seen          = 1;
      end
    endfunction

    function bit side_far_possible(int unsigned book, bit side);
      return far_possible.exists(book * 2 + side);
    endfunction

    function bit book_uncertain(int unsigned book);
      return win_lost.exists(book * 2) || win_lost.exists(book * 2 + 1) || claimed.exists(book);
    endfunction

    // A recentering that may have run on a later state loses both windows of its book
    function void lose_windows(int unsigned book);
      win_lost[book*2]   = 1;
      win_lost[book*2+1] = 1;
      windows_lost++;

      // The windows are lost from the last event on, which the latest records already carry
      for (int side = 0; side < 2; side++) begin
        note_far(book * 2 + side);
        if (!side_far_possible(book, side[0]) || !history.exists(book * 2 + side)) continue;
        if (history[book*2+side].size() > 0) begin
          history[book*2+side][history[book*2+side].size()-1].far_possible = 1;
          history[book*2+side][history[book*2+side].size()-1].may_wait = 1;
          wait_seen = 1;
        end
      end
    endfunction

    // Keep the moves of the book's last event that agree with the slides and jumps that the
    // counters saw, and return an error text when none does
    function string confirm_moves(int unsigned book, int unsigned slides, int unsigned jumps);
      gob_window_move_t moves       [2][$];
      gob_window_move_t kept        [2][$];
      gob_window_move_t keep;
      int unsigned      key;
      int unsigned      slide_count;
      int unsigned      jump_count;
      string            text;

      // A side that the event left alone keeps its windows
      for (int side = 0; side < 2; side++) begin
        key = book * 2 + side;
        if (win_moves.exists(key) && win_moves[key].size() > 0) moves[side] = win_moves[key];
        else begin
          keep.start = 0;
          keep.kind  = RECENTER_NONE;
          moves[side].push_back(keep);
        end
      end

      for (int bid = 0; bid < moves[0].size(); bid++) begin
        for (int ask = 0; ask < moves[1].size(); ask++) begin
          slide_count = (moves[0][bid].kind == RECENTER_SLIDE) + (moves[1][ask].kind == RECENTER_SLIDE);
          jump_count  = (moves[0][bid].kind == RECENTER_JUMP) + (moves[1][ask].kind == RECENTER_JUMP);
          if (slide_count != slides || jump_count != jumps) continue;
          kept[0].push_back(moves[0][bid]);
          kept[1].push_back(moves[1][ask]);
        end
      end

      if (kept[0].size() == 0) begin
        text = $sformatf(
            "book %0d: the counters saw %0d slides and %0d jumps, the windows allow",
            book,
            slides,
            jumps
        );
        for (int side = 0; side < 2; side++) begin
          for (int index = 0; index < moves[side].size(); index++) begin
            text = {
              text,
              $sformatf(
                  " %s%0d:%s",
                  (side == 0) ? "bid@" : "ask@",
                  moves[side][index].start,
                  moves[side][index].kind.name()
              )
            };
          end
        end
        lose_windows(book);
        return text;
      end

      // Windows of the moves that agree
      for (int side = 0; side < 2; side++) begin
        key = book * 2 + side;
        if (!win_moves.exists(key) || win_moves[key].size() == 0) continue;
        win_start[key].delete();
        for (int index = 0; index < kept[side].size(); index++)
        add_start(key, kept[side][index].start);
        win_moves.delete(key);
      end
      slides_confirmed += slides;
      jumps_confirmed += jumps;
      return "";
    endfunction

    // Once no recentering can still run, a lost window rests where its best needs none
    function void settle_windows();
      int unsigned best;
      int unsigned resting[$];
      foreach (win_lost[key]) begin
        if (best_offset(key / 2, key[0], best)) begin
          resting_windows(key[0], best, resting);
          win_start[key] = resting;
        end else if (win_start.exists(key)) begin
          win_start.delete(key);
        end
      end
      win_lost.delete();
      win_moves.delete();
      claimed.delete();
    endfunction

    // Empty both sides and every order of a book
    function void clear_book(int unsigned book);
      if (orders.exists(book)) begin
        live_orders -= orders[book].num();
        orders.delete(book);
      end
      for (int side = 0; side < 2; side++) begin
        if (levels.exists(book * 2 + side)) begin
          level_total -= levels[book*2+side].num();
          levels.delete(book * 2 + side);
        end
      end
      if (old_orders.exists(book)) old_orders.delete(book);
      for (int side = 0; side < 2; side++) begin
        if (win_start.exists(book * 2 + side)) win_start.delete(book * 2 + side);
        if (win_moves.exists(book * 2 + side)) win_moves.delete(book * 2 + side);
        if (win_lost.exists(book * 2 + side)) win_lost.delete(book * 2 + side);
      end
    endfunction

    function void queue_exception(gob_exc_e reason, gob_event_t beat, int unsigned book,
                                  longint index);
      gob_model_exc_t entry;
      entry.reason   = reason;
      entry.locate   = beat.locate;
      entry.book     = book;
      entry.order_id = beat.order_id;
      entry.seq      = beat.seq;
      entry.index    = index;
      exceptions.push_back(entry);
      count(reason.name());
    endfunction

    // Range check on the full signed values, with no wrap
    function bit range_offset(int unsigned book, logic [31:0] price, output int unsigned offset);
      longint difference;
      difference = longint'($signed(price)) - longint'($signed(base_of(book)));
      offset     = difference[31:0];
      return difference >= 0 && difference < longint'(range_ticks);
    endfunction

    function void note_error(string message);
      errors++;
      last_error = message;
    endfunction

    // A new level that the design dropped for want of a far slot
    function bit far_full(gob_event_t beat, int unsigned book, bit side, int unsigned offset,
                          bit side_was_empty);
      if (!far_full_seq.exists(beat.seq)) return 0;
      if (!far_levels) begin
        note_error($sformatf("FAR_FULL at seq %0d in a build without the far store", beat.seq));
      end else if (level_exists(book, side, offset)) begin
        note_error($sformatf("FAR_FULL at seq %0d for a level that already exists", beat.seq));
      end else if (side_was_empty) begin
        note_error($sformatf("FAR_FULL at seq %0d for the first level of an empty side", beat.seq));
      end else if (level_total < FAR_BANKS * FAR_WAYS) begin
        note_error($sformatf(
                   "FAR_FULL at seq %0d with %0d levels held, fewer than one key's %0d slots",
                   beat.seq,
                   level_total,
                   FAR_BANKS * FAR_WAYS
                   ));
      end
      return 1;
    endfunction

    // Book counters of one tracked event, rejects being reasons 1 to 6
    function void count_book(int unsigned book, gob_exc_e exc, bit [1:0] published);
      if (!book_applied.exists(book)) begin
        book_applied[book]  = 0;
        book_rejected[book] = 0;
        book_updates[book]  = 0;
      end
      if (exc inside {[EXC_UNKNOWN_ID : EXC_QTY_MISMATCH]}) book_rejected[book]++;
      else book_applied[book]++;
      book_updates[book] += published[0] + published[1];
    endfunction

    // Apply one accepted beat
    function gob_model_result_t apply(gob_event_t beat);
      gob_model_result_t       result;
      gob_model_order_t        order;
      gob_view_t               old_view      [2];
      gob_view_t               middle;
      gob_view_t               new_view;
      gob_model_record_t       record;
      logic              [1:0] old_state;
      int unsigned             book;
      int unsigned             offset;
      int unsigned             key;
      longint unsigned         order_id;
      bit                      live;
      bit                      stale_mark;
      bit                      overflow;
      bit                      dropped;
      bit                      replace_moved;
      bit                      in_range;
      bit                      both_sides;
      bit                [1:0] touched;
      bit                [1:0] was_empty;
      bit                [1:0] may_wait;
      int                      window        [2];
      gob_exc_e                exc;
      gob_recenter_e           recenter;
      gob_cause_e              cause;

      result       = '{default: 0, exc: EXC_NONE};
      result.index = event_index;
      result.exc   = EXC_NONE;
      event_index++;

      // Count by type
      count(accept_counter(beat.etype));

      // Sequence check over every beat; a gap flags every book side
      if (have_seq && beat.seq != expect_seq) begin
        result.gap = 1;
        count("SEQ_GAP");
        gap_beats.push_back(result.index);
      end
      have_seq   = 1;
      expect_seq = beat.seq + 1;

      // Directory lookup
      if (beat.locate >= dir_locates || !directory.exists(beat.locate)) begin
        count("UNTRACKED");
        return result;
      end
      book           = directory[beat.locate];
      result.tracked = 1;
      result.book    = book;

      old_state      = state_of(book);
      old_view[0]    = compute_view(book, SIDE_BID);
      old_view[1]    = compute_view(book, SIDE_ASK);
      was_empty      = {side_levels(book, SIDE_ASK) == 0, side_levels(book, SIDE_BID) == 0};
      order_id       = beat.order_id;
      live           = order_live(book, order_id);
      if (live) order = orders[book][order_id];
      else order = '{default: 0};

      // The specification leaves events on stranded orders undefined
      if (beat.etype inside {EV_ADD, EV_CANCEL, EV_EXECUTE, EV_DELETE, EV_REPLACE}
          && old_orders.exists(
              book
          ) && old_orders[book].exists(
              order_id
          )) begin
        note_error($sformatf(
                   "seq %0d reaches order %0d of book %0d added under its old locate",
                   beat.seq,
                   order_id,
                   book
                   ));
      end

      exc           = EXC_NONE;
      stale_mark    = 0;
      cause         = CAUSE_PRICE_RANGE;
      overflow      = 0;
      dropped       = 0;
      replace_moved = 0;
      both_sides    = 0;
      touched       = 0;
      in_range      = range_offset(book, beat.price, offset);

      // First matching exception, then the effect
      case (beat.etype)
        EV_ADD: begin
          touched[beat.side] = 1;
          if (live) exc = EXC_DUPLICATE_ADD;
          else if (beat.qty == 0) exc = EXC_QTY_MISMATCH;
          else if (!in_range) exc = EXC_PRICE_RANGE;
          else if (table_full(beat)) exc = EXC_TABLE_FULL;
          else begin
            order.side = beat.side;
            order.price = beat.price;
            order.qty = beat.qty;
            orders[book][order_id] = order;
            live_orders++;
            dropped = far_full(beat, book, beat.side, offset, side_levels(book, beat.side) == 0);
            if (!dropped) overflow = level_add(book, beat.side, offset, beat.qty);
          end
        end

        EV_CANCEL, EV_EXECUTE: begin
          touched[order.side] = live;
          if (!live) exc = EXC_UNKNOWN_ID;
          else if (beat.qty == 0 || beat.qty > order.qty) exc = EXC_QTY_MISMATCH;
          else begin
            level_sub(book, order.side, int'(order.price) - base_of(book), beat.qty,
                      beat.qty == order.qty);
            if (beat.qty == order.qty) begin
              orders[book].delete(order_id);
              live_orders--;
            end else begin
              orders[book][order_id].qty = order.qty - beat.qty;
            end
          end
        end

        EV_DELETE: begin
          touched[order.side] = live;
          if (!live) exc = EXC_UNKNOWN_ID;
          else begin
            level_sub(book, order.side, int'(order.price) - base_of(book), order.qty, 1);
            orders[book].delete(order_id);
            live_orders--;
          end
        end

        EV_REPLACE: begin
          result.replace = 1;
          touched[order.side] = live;
          if (!live) exc = EXC_UNKNOWN_ID;
          else if (beat.qty == 0) exc = EXC_QTY_MISMATCH;
          else if (!in_range) exc = EXC_PRICE_RANGE;
          else begin
            // Remove from the old level, then add at the new one
            level_sub(book, order.side, int'(order.price) - base_of(book), order.qty, 1);
            middle        = compute_view(book, order.side);
            replace_moved = (middle != old_view[order.side]);

            // A first half that empties the side lets the second half place the window, as the
            // first level of an empty side is never a far level
            if (side_levels(book, order.side) == 0) was_empty[order.side] = 1;
            dropped = far_full(beat, book, order.side, offset, was_empty[order.side]);
            if (!dropped) overflow = level_add(book, order.side, offset, beat.qty);
            orders[book][order_id].price = beat.price;
            orders[book][order_id].qty   = beat.qty;
          end
        end

        // A CLEAR empties the book under a new epoch and publishes nothing until LIVE
        EV_CLEAR: begin
          clear_book(book);
          epoch[book]      = (epoch_of(book) + 1) % (1 << EPOCH_W);
          book_state[book] = ST_BUILDING;
          stale_flag[book] = 0;
        end

        // LIVE ends a rebuild, in STALE if a stale cause arrived meanwhile
        EV_LIVE: begin
          if (old_state == ST_BUILDING) begin
            book_state[book] = (stale_flag.exists(book) && stale_flag[book]) ? ST_STALE : ST_LIVE;
            stale_flag[book] = 0;
            both_sides       = 1;
          end
        end

        default: exc = EXC_BAD_TYPE;
      endcase

      // Exceptions and state marks
      if (exc != EXC_NONE) begin
        result.exc = exc;
        queue_exception(exc, beat, book, result.index);
        if (exc == EXC_PRICE_RANGE) begin
          stale_mark = 1;
          cause      = CAUSE_PRICE_RANGE;
        end
      end
      if (overflow) begin
        result.exc = EXC_LEVEL_OVERFLOW;
        queue_exception(EXC_LEVEL_OVERFLOW, beat, book, result.index);
        stale_mark = 1;
        cause      = CAUSE_LEVEL_OVERFLOW;
      end
      if (dropped) begin
        result.exc = EXC_FAR_FULL;
        queue_exception(EXC_FAR_FULL, beat, book, result.index);
        stale_mark = 1;
        cause      = CAUSE_FAR_FULL;
      end
      if (stale_mark && stale_cause(book, cause)) both_sides = 1;
      result.state_changed = both_sides;
      if (both_sides) count("BOTH_SIDES");
      result.building = (state_of(book) == ST_BUILDING);
      if (beat.etype == EV_CLEAR || both_sides) touched = 2'b11;

      // Views that may wait, judged in the window of the event before any move it needs
      may_wait = 0;
      for (int side = 0; side < 2; side++) begin
        window[side] = -1;
        if (!touched[side]) continue;
        may_wait[side] = view_may_wait(book, side[0], was_empty[side]);
        window[side]   = event_window(book, side[0], was_empty[side]);
      end

      // Recentering that the event needs
      for (int side = 0; side < 2; side++) begin
        if (!touched[side]) continue;
        recenter = track_window(book, side[0], was_empty[side]);
        if (recenter != RECENTER_NONE) result.recenter = 1;
        if (recenter == RECENTER_JUMP) result.jump = 1;
        note_far(book * 2 + side);
      end
      if (result.recenter) recenter_events++;

      // Publication, bid side first, none while BUILDING
      for (int side = 0; side < 2; side++) begin
        key                 = book * 2 + side;
        new_view            = compute_view(book, side[0]);
        view[key]           = new_view;
        record.view         = new_view;
        record.state        = state_of(book);
        record.seq          = beat.seq;
        record.timestamp    = beat.timestamp;
        record.locate       = beat.locate;
        record.index        = result.index;
        record.far_possible = side_far_possible(book, side[0]);
        record.may_wait     = may_wait[side];
        record.window       = window[side];
        if (may_wait[side]) wait_seen = 1;
        if (result.building) continue;
        if (new_view != old_view[side] || (replace_moved && side == order.side)) begin
          result.view_changed[side] = 1;
        end
        if (result.view_changed[side] || result.state_changed) begin
          result.published[side] = 1;
          records[key].push_back(record);
        end

        // Latest event of the side, which a late far pull publishes
        if (far_levels && touched[side]) history[key].push_back(record);
      end
      count_book(book, exc, result.published);
      return result;
    endfunction

    // Table full only when told so by the design above 85% load, or when truly full
    function bit table_full(gob_event_t beat);
      if (live_orders >= table_entries + STASH_ENTRIES) return 1;
      if (table_full_seq.exists(beat.seq)) begin
        if (live_orders * 100 < table_entries * 85) begin
          note_error(
              $sformatf(
              "TABLE_FULL at seq %0d with %0d live orders, below 85%% load", beat.seq, live_orders
              ));
        end
        return 1;
      end
      return 0;
    endfunction

    function string view_text(gob_view_t shown);
      string text;
      text = $sformatf(
          "n=%0d best %0d qty %0d cnt %0d",
          shown.nlevels,
          $signed(
              shown.best_price
          ),
          shown.best_qty,
          shown.best_count
      );
      for (int level = 0; level < 4; level++) begin
        if (level + 1 < shown.nlevels) begin
          text = {
            text,
            $sformatf(
                " | +%0d %0d/%0d",
                shown.depth[level].distance,
                shown.depth[level].qty,
                shown.depth[level].count
            )
          };
        end
      end
      return text;
    endfunction

  endclass

endpackage
