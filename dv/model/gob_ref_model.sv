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
    gob_exc_e    exc;
  } gob_model_result_t;

  class gob_ref_model;

    // Build sizes
    int unsigned             num_books;
    int unsigned             win_ticks;
    int unsigned             topn_levels;
    int unsigned             dir_locates;
    int unsigned             table_entries;

    // Configuration
    int unsigned             directory[int unsigned];
    int unsigned             base[int unsigned];

    // Books, orders and levels
    logic              [1:0] book_state[int unsigned];
    gob_model_order_t        orders[int unsigned][longint unsigned];
    gob_level_t              levels[int unsigned][int unsigned];
    int unsigned             live_orders;

    // Views and publications, keyed by book * 2 + side
    gob_view_t               view[int unsigned];
    gob_model_record_t       records[int unsigned]                      [$];

    // Sequence check and gap flags
    bit                      have_seq;
    int unsigned             expect_seq;
    longint                  gap_events[int unsigned]                   [$];

    // Exceptions, counters and table-full rejects taken from the design
    gob_model_exc_t          exceptions                             [$];
    longint                  counters[string];
    bit                      table_full_seq[int unsigned];
    longint                  event_index;
    int                      errors;
    string                   last_error;

    function new(int unsigned topn_levels = TOPN_PUB);
      this.num_books     = NUM_BOOKS;
      this.win_ticks     = WIN_TICKS;
      this.topn_levels   = topn_levels;
      this.dir_locates   = DIR_LOCATES;
      this.table_entries = ORD_ENTRIES;
      reset();
    endfunction

    // Return to the state after reset and the init walk
    function void reset();
      directory.delete();
      base.delete();
      book_state.delete();
      orders.delete();
      levels.delete();
      view.delete();
      records.delete();
      gap_events.delete();
      exceptions.delete();
      counters.delete();
      live_orders = 0;
      have_seq    = 0;
      expect_seq  = 0;
      event_index = 0;
      errors      = 0;
    endfunction

    // Register side
    function void set_directory(int unsigned locate, int unsigned book, bit valid);
      if (valid && locate < dir_locates) directory[locate] = book;
      else if (directory.exists(locate)) directory.delete(locate);
    endfunction

    function void set_base(int unsigned book, int unsigned price);
      base[book] = price;
    endfunction

    function void mark_stale(int unsigned book);
      book_state[book] = ST_STALE;
    endfunction

    function int unsigned base_of(int unsigned book);
      return base.exists(book) ? base[book] : 0;
    endfunction

    function logic [1:0] state_of(int unsigned book);
      return book_state.exists(book) ? book_state[book] : ST_LIVE;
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

    // Level arithmetic, saturating; returns 1 on overflow
    function bit level_add(int unsigned book, bit side, int unsigned offset, int unsigned qty);
      int unsigned     key;
      gob_level_t      level;
      longint unsigned sum_qty;
      int unsigned     sum_count;
      bit              overflow;

      key   = book * 2 + side;
      level = '0;
      if (levels.exists(key) && levels[key].exists(offset)) level = levels[key][offset];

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
      if (levels.exists(key) && levels[key].exists(offset)) level = levels[key][offset];

      level.qty = (level.qty > qty) ? level.qty - qty : 0;
      if (remove_order && level.count > 0) level.count = level.count - 1;

      // Drop an empty level, which is held as qty 0 and count 0
      if (level.count == 0) begin
        if (levels.exists(key) && levels[key].exists(offset)) levels[key].delete(offset);
      end else begin
        levels[key][offset] = level;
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

    // Window check on the full signed values, with no wrap
    function bit window_offset(int unsigned book, logic [31:0] price, output int unsigned offset);
      longint difference;
      difference = longint'($signed(price)) - longint'($signed(base_of(book)));
      offset     = difference[31:0];
      return difference >= 0 && difference < longint'(win_ticks);
    endfunction

    function void note_error(string message);
      errors++;
      last_error = message;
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
      bit                      replace_moved;
      bit                      in_range;
      gob_exc_e                exc;

      result       = '{default: 0, exc: EXC_NONE};
      result.index = event_index;
      result.exc   = EXC_NONE;
      event_index++;

      // Count by type
      count(accept_counter(beat.etype));

      // Sequence check over every beat
      if (have_seq && beat.seq != expect_seq) begin
        result.gap = 1;
        count("SEQ_GAP");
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
      if (result.gap) gap_events[book].push_back(result.index);

      old_state   = state_of(book);
      old_view[0] = compute_view(book, SIDE_BID);
      old_view[1] = compute_view(book, SIDE_ASK);
      order_id    = beat.order_id;
      live        = order_live(book, order_id);
      if (live) order = orders[book][order_id];
      else order = '{default: 0};

      exc           = EXC_NONE;
      stale_mark    = 0;
      overflow      = 0;
      replace_moved = 0;
      in_range      = window_offset(book, beat.price, offset);

      // First matching exception, then the effect
      case (beat.etype)
        EV_ADD: begin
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
            overflow = level_add(book, beat.side, offset, beat.qty);
          end
        end

        EV_CANCEL, EV_EXECUTE: begin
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
          if (!live) exc = EXC_UNKNOWN_ID;
          else begin
            level_sub(book, order.side, int'(order.price) - base_of(book), order.qty, 1);
            orders[book].delete(order_id);
            live_orders--;
          end
        end

        EV_REPLACE: begin
          result.replace = 1;
          if (!live) exc = EXC_UNKNOWN_ID;
          else if (beat.qty == 0) exc = EXC_QTY_MISMATCH;
          else if (!in_range) exc = EXC_PRICE_RANGE;
          else begin
            // Remove from the old level, then add at the new one
            level_sub(book, order.side, int'(order.price) - base_of(book), order.qty, 1);
            middle                       = compute_view(book, order.side);
            replace_moved                = (middle != old_view[order.side]);
            overflow                     = level_add(book, order.side, offset, beat.qty);
            orders[book][order_id].price = beat.price;
            orders[book][order_id].qty   = beat.qty;
          end
        end

        EV_CLEAR, EV_LIVE: begin
        end

        default: exc = EXC_BAD_TYPE;
      endcase

      // Exceptions and state marks
      if (exc != EXC_NONE) begin
        result.exc = exc;
        queue_exception(exc, beat, book, result.index);
        if (exc == EXC_PRICE_RANGE) stale_mark = 1;
      end
      if (overflow) begin
        result.exc = EXC_LEVEL_OVERFLOW;
        queue_exception(EXC_LEVEL_OVERFLOW, beat, book, result.index);
        stale_mark = 1;
      end
      if (stale_mark && old_state != ST_STALE) begin
        book_state[book]     = ST_STALE;
        result.state_changed = 1;
      end

      // Publication, bid side first
      for (int side = 0; side < 2; side++) begin
        key = book * 2 + side;
        new_view = compute_view(book, side[0]);
        view[key] = new_view;
        if (new_view != old_view[side] || (replace_moved && side == order.side)) begin
          result.view_changed[side] = 1;
        end
        if (result.view_changed[side] || result.state_changed) begin
          result.published[side] = 1;
          record.view            = new_view;
          record.state           = state_of(book);
          record.seq             = beat.seq;
          record.timestamp       = beat.timestamp;
          record.locate          = beat.locate;
          record.index           = result.index;
          records[key].push_back(record);
        end
      end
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
