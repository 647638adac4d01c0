// Order table reference model

package ordtab_ref_pkg;
  import gob_pkg::*;

  typedef bit [72:0] ref_key_t;

  typedef struct {
    bit          side;
    int          price;
    int unsigned qty;
  } ref_order_t;

  // Expected outcome of one slot
  typedef struct {
    gob_exc_e          exc;
    bit                lvl_valid;
    bit                side;
    bit [OFFSET_W-1:0] offset;
    bit                lvl_add;
    int unsigned       lvl_qty;
    bit                lvl_cnt;
    bit                repl_ok;
    bit                full_ok;
  } ref_result_t;

  class ordtab_ref;
    ref_order_t orders         [ref_key_t];
    ref_key_t   keys           [        $];
    int         key_pos        [ref_key_t];
    bit         last_repl_ok;
    bit         last_repl_side;

    function new();
      clear();
    endfunction

    function void clear();
      orders.delete();
      keys.delete();
      key_pos.delete();
      last_repl_ok   = 0;
      last_repl_side = 0;
    endfunction

    function int live_count();
      return keys.size();
    endfunction

    function ref_key_t key_of(int unsigned book, longint unsigned order_id);
      return {book[8:0], order_id};
    endfunction

    // Random live order, or 0 when the table is empty
    function bit pick(output ref_key_t key);
      if (keys.size() == 0) begin
        return 0;
      end
      key = keys[$urandom_range(keys.size()-1)];
      return 1;
    endfunction

    function void insert(ref_key_t key, ref_order_t order);
      orders[key]  = order;
      key_pos[key] = keys.size();
      keys.push_back(key);
    endfunction

    function void remove(ref_key_t key);
      int       pos;
      ref_key_t last;
      pos = key_pos[key];
      last = keys[keys.size()-1];
      keys[pos] = last;
      key_pos[last] = pos;
      void'(keys.pop_back());
      key_pos.delete(key);
      orders.delete(key);
    endfunction

    // Offset of a price against a base, and whether it is in the window
    static function bit in_window(int price, int base, output bit [OFFSET_W-1:0] offset);
      longint diff;
      diff   = longint'(price) - longint'(base);
      offset = OFFSET_W'(diff);
      return (diff >= 0) && (diff < longint'(WIN_TICKS));
    endfunction

    // Apply one slot of an order event
    function ref_result_t apply(bit replace_add, int unsigned book, gob_event_t evt, int base);
      ref_result_t                res;
      ref_key_t                   key;
      bit                         live;
      bit          [OFFSET_W-1:0] new_offset;
      bit          [OFFSET_W-1:0] old_offset;
      bit                         price_ok;
      ref_order_t                 order;

      res      = '{exc: EXC_NONE, default: 0};
      key      = key_of(book, evt.order_id);
      live     = orders.exists(key);
      price_ok = in_window(int'(evt.price), base, new_offset);
      if (live) begin
        order = orders[key];
        void'(in_window(order.price, base, old_offset));
      end

      if (replace_add) begin
        if (last_repl_ok) begin
          res.lvl_valid = 1;
          res.side      = last_repl_side;
          res.offset    = new_offset;
          res.lvl_add   = 1;
          res.lvl_qty   = evt.qty;
          res.lvl_cnt   = 1;
        end
        last_repl_ok = 0;
        return res;
      end

      case (evt.etype)
        EV_ADD: begin
          if (live) res.exc = EXC_DUPLICATE_ADD;
          else if (evt.qty == 0) res.exc = EXC_QTY_MISMATCH;
          else if (!price_ok) res.exc = EXC_PRICE_RANGE;
          else begin
            res.full_ok   = 1;
            res.lvl_valid = 1;
            res.side      = evt.side;
            res.offset    = new_offset;
            res.lvl_add   = 1;
            res.lvl_qty   = evt.qty;
            res.lvl_cnt   = 1;
            insert(key, '{side: evt.side, price: int'(evt.price), qty: evt.qty});
          end
        end
        EV_CANCEL, EV_EXECUTE: begin
          if (!live) res.exc = EXC_UNKNOWN_ID;
          else if ((evt.qty == 0) || (evt.qty > order.qty)) res.exc = EXC_QTY_MISMATCH;
          else begin
            res.lvl_valid = 1;
            res.side      = order.side;
            res.offset    = old_offset;
            res.lvl_qty   = evt.qty;
            res.lvl_cnt   = (order.qty == evt.qty);
            if (order.qty == evt.qty) remove(key);
            else orders[key].qty = order.qty - evt.qty;
          end
        end
        EV_DELETE: begin
          if (!live) res.exc = EXC_UNKNOWN_ID;
          else begin
            res.lvl_valid = 1;
            res.side      = order.side;
            res.offset    = old_offset;
            res.lvl_qty   = order.qty;
            res.lvl_cnt   = 1;
            remove(key);
          end
        end
        EV_REPLACE: begin
          last_repl_ok = 0;
          if (!live) res.exc = EXC_UNKNOWN_ID;
          else if (evt.qty == 0) res.exc = EXC_QTY_MISMATCH;
          else if (!price_ok) res.exc = EXC_PRICE_RANGE;
          else begin
            res.lvl_valid     = 1;
            res.side          = order.side;
            res.offset        = old_offset;
            res.lvl_qty       = order.qty;
            res.lvl_cnt       = 1;
            res.repl_ok       = 1;
            last_repl_ok      = 1;
            last_repl_side    = order.side;
            orders[key].price = int'(evt.price);
            orders[key].qty   = evt.qty;
          end
        end
        EV_CLEAR, EV_LIVE: begin
        end
        default: res.exc = EXC_BAD_TYPE;
      endcase
      return res;
    endfunction

    // A new epoch of a book leaves none of its orders live
    function void clear_book(int unsigned book);
      ref_key_t old_keys[$];
      old_keys = keys;
      foreach (old_keys[k]) begin
        if (int'(old_keys[k][72:64]) == int'(book)) begin
          remove(old_keys[k]);
        end
      end
    endfunction

    // Undo an ADD that the table rejected as full
    function void undo_add(int unsigned book, longint unsigned order_id);
      remove(key_of(book, order_id));
    endfunction
  endclass

endpackage
