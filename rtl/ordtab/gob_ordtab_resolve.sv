// Order resolve, exceptions and table write

module gob_ordtab_resolve
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gob_pipe_if.unit   pipe,
    gob_book_if.reader book,

    // S4 lookup result, entry valid when the order was found
    input gob_ord_loc_t                    look_loc,
    input gob_ord_entry_t                  look_entry,
    input logic           [ ORD_SLOTS-1:0] look_free,
    input logic           [ORD_ROW_AW-1:0] look_rows [ORD_BANKS],

    // S4 victim for an ADD that finds no free slot
    input logic           [ORD_SLOT_W-1:0] victim_slot,
    input gob_ord_entry_t                  victim_entry,

    // Order IDs of the slots in S1 to S3, which reach S2 to S4 when the victim is in S5
    input logic [           2:0] younger_valid,
    input logic [ORDER_ID_W-1:0] younger_id   [3],

    // Free stash entry
    input logic               stash_free_any,
    input logic [STASH_W-1:0] stash_free_idx,

    // Engine writes and sweeper clears of the last cycles
    input logic              [ENG_LOG-1:0] eng_log_valid,
    input gob_ord_slot_loc_t               eng_log_loc  [  ENG_LOG],
    input gob_sweep_rec_t                  sweep_log    [SWEEP_LOG],

    // Table write
    output logic                            ram_we,
    output logic           [ORD_BANK_W-1:0] ram_bank,
    output logic           [ORD_ROW_AW-1:0] ram_row,
    output logic                            ram_way,
    output gob_ord_entry_t                  ram_entry,
    output logic                            stash_we,
    output logic           [   STASH_W-1:0] stash_idx,
    output gob_ord_entry_t                  stash_entry,
    output logic                            kick,

    // RAM bank this slot may write and whether it may kick, known before its accept
    output logic                  intent_valid,
    output logic [ORD_BANK_W-1:0] intent_bank,
    output logic [ORD_ROW_AW-1:0] intent_row,
    output logic                  intent_kick,

    gob_ord_if.ordtab ord
);

  // Writes of the slots in S6 to S9
  gob_ord_rec_t                    rec_q           [WRITE_AGE];

  // S5 registers
  gob_ord_loc_t                    cur_loc_q;
  gob_ord_entry_t                  cur_entry_q;
  logic                            fwd_ahead_q;
  logic           [ ORD_SLOTS-1:0] free_q;
  logic           [ORD_ROW_AW-1:0] rows_q          [ORD_BANKS];
  logic           [ORD_SLOT_W-1:0] victim_slot_q;
  gob_ord_entry_t                  victim_entry_q;
  logic                            victim_young_q;

  // S4 forwarding
  gob_ord_loc_t                    fwd_loc;
  gob_ord_entry_t                  fwd_entry;

  // S5 working values
  gob_ord_loc_t                    cur_loc;
  gob_ord_entry_t                  cur_entry;
  logic                            live;
  logic           [ ORD_SLOTS-1:0] touched_early;
  logic           [ ORD_SLOTS-1:0] touched_early_q;
  logic           [ ORD_SLOTS-1:0] touched;
  logic           [ ORD_SLOTS-1:0] claimable;
  logic                            victim_young;
  logic                            victim_ok;
  gob_ord_loc_t                    wr_loc;
  logic                            ram_free;
  gob_ord_loc_t                    add_loc;
  logic           [           3:0] etype;
  logic           [     QTY_W-1:0] qty;
  logic                            acting;
  logic                            is_add;
  logic                            is_reduce;
  logic                            is_delete;
  logic                            is_replace;
  logic                            order_event;
  gob_exc_e                        exc;
  logic                            accept;
  logic           [     QTY_W-1:0] rest_qty;
  gob_ord_entry_t                  new_entry;
  logic           [  OFFSET_W-1:0] old_offset;
  logic                            replace_add;

  // Match a sweeper clear with one bank slot
  function automatic logic sweep_touches(input gob_sweep_rec_t rec,
                                         input gob_ord_slot_loc_t slot_loc);
    return rec.valid && (rec.bank == slot_loc.bank) && (rec.row == slot_loc.row)
        && rec.ways[slot_loc.way];
  endfunction

  // Take the newest older writer in S6 to S8, S5 is settled next cycle
  always_comb begin
    logic found;
    fwd_loc   = look_loc;
    fwd_entry = look_entry;
    found     = 1'b0;
    for (int unsigned k = 0; k < WRITE_AGE - 1; k++) begin
      if (pipe.ord_fwd_sel[k+1] && rec_q[k].wrote && !found) begin
        fwd_loc   = rec_q[k].loc;
        fwd_entry = rec_q[k].entry;
        found     = 1'b1;
      end
    end
  end

  // Register the S4 result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_loc_q      <= '0;
      cur_entry_q    <= '0;
      fwd_ahead_q    <= 1'b0;
      free_q         <= '0;
      victim_slot_q  <= '0;
      victim_entry_q <= '0;
      victim_young_q <= 1'b0;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        rows_q[b] <= '0;
      end
    end else begin
      cur_loc_q      <= fwd_loc;
      cur_entry_q    <= fwd_entry;
      fwd_ahead_q    <= pipe.ord_fwd_sel[0];
      free_q         <= look_free;
      victim_slot_q  <= victim_slot;
      victim_entry_q <= victim_entry;
      victim_young_q <= victim_young;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        rows_q[b] <= look_rows[b];
      end
    end
  end

  // Settle against the slot one ahead
  always_comb begin
    if (fwd_ahead_q && rec_q[0].wrote) begin
      cur_loc   = rec_q[0].loc;
      cur_entry = rec_q[0].entry;
    end else begin
      cur_loc   = cur_loc_q;
      cur_entry = cur_entry_q;
    end
    live = cur_entry.valid;
  end

  // Check the candidate slots against the older writes a cycle early
  // Every log entry but the newest of each kind is already held while the slot is in S4, and the
  // logs shift every cycle, so only the newest writes are compared in S5.
  always_comb begin
    for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
      gob_ord_slot_loc_t slot_loc;
      slot_loc.bank = ORD_BANK_W'(s / ORD_WAYS);
      slot_loc.row = look_rows[slot_loc.bank];
      slot_loc.way = 1'(s % ORD_WAYS);
      touched_early[s] = 1'b0;
      for (int unsigned k = 0; k < WRITE_AGE - 1; k++) begin
        if (rec_q[k].wrote && !rec_q[k].loc.in_stash && (rec_q[k].loc.bank == slot_loc.bank)
            && (rec_q[k].loc.row == slot_loc.row) && (rec_q[k].loc.way == slot_loc.way)) begin
          touched_early[s] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < ENG_LOG - ORD_BANKS; k++) begin
        if (eng_log_valid[k] && (eng_log_loc[k] == slot_loc)) begin
          touched_early[s] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < SWEEP_LOG - ORD_BANKS; k++) begin
        if (sweep_touches(sweep_log[k], slot_loc)) begin
          touched_early[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched_early_q <= '0;
    end else begin
      touched_early_q <= touched_early;
    end
  end

  // Refuse the slots written since this slot read its buckets
  always_comb begin
    for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
      gob_ord_slot_loc_t slot_loc;
      slot_loc.bank = ORD_BANK_W'(s / ORD_WAYS);
      slot_loc.row = rows_q[slot_loc.bank];
      slot_loc.way = 1'(s % ORD_WAYS);
      touched[s] = touched_early_q[s]
                || (rec_q[0].wrote && !rec_q[0].loc.in_stash && (rec_q[0].loc.bank == slot_loc.bank)
                    && (rec_q[0].loc.row == slot_loc.row) && (rec_q[0].loc.way == slot_loc.way));
      for (int unsigned k = 0; k < ORD_BANKS; k++) begin
        if (eng_log_valid[k] && (eng_log_loc[k] == slot_loc)) begin
          touched[s] = 1'b1;
        end

        // A slot the sweeper cleared after the read is no victim, or its stale entry would come
        // back into the stash
        if (sweep_touches(sweep_log[k], slot_loc)) begin
          touched[s] = 1'b1;
        end
      end
      claimable[s] = free_q[s] && !touched[s];
    end
  end

  // Find younger slots on the victim a cycle early, to keep the compare off the write path
  always_comb begin
    victim_young = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (younger_valid[k] && (younger_id[k] == victim_entry.order_id)) begin
        victim_young = 1'b1;
      end
    end
  end

  // Kick the S3 victim straight to the stash when no slot is free, unless a younger slot in
  // S2 to S4 may hold it. The slot in S1 finds it in both places with the same content.
  assign victim_ok = victim_entry_q.valid && !touched[victim_slot_q] && !victim_young_q
                  && stash_free_any;

  // A claimable slot, else the victim, else a free stash entry
  always_comb begin
    ram_free = |claimable;
    add_loc  = '0;
    if (ram_free) begin
      for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
        if (claimable[s]) begin
          add_loc.bank = ORD_BANK_W'(s / ORD_WAYS);
          add_loc.way  = 1'(s % ORD_WAYS);
        end
      end
      add_loc.row = rows_q[add_loc.bank];
    end else if (victim_ok) begin
      add_loc.bank = ORD_BANK_W'(victim_slot_q / ORD_WAYS);
      add_loc.way  = victim_slot_q[0];
      add_loc.row  = rows_q[add_loc.bank];
    end else begin
      add_loc.in_stash  = 1'b1;
      add_loc.stash_idx = stash_free_idx;
    end
  end

  // Decode the slot
  always_comb begin
    etype       = pipe.s[5].evt.etype;
    qty         = pipe.s[5].evt.qty;
    acting      = pipe.s[5].valid && pipe.s[5].tracked && (pipe.s[5].kind == SLOT_EVENT);
    is_add      = etype == EV_ADD;
    is_reduce   = (etype == EV_CANCEL) || (etype == EV_EXECUTE);
    is_delete   = etype == EV_DELETE;
    is_replace  = etype == EV_REPLACE;
    order_event = is_order_event(etype);
    replace_add = pipe.s[5].valid && pipe.s[5].tracked && (pipe.s[5].kind == SLOT_REPLACE_ADD);
  end

  // Exceptions, first match wins
  always_comb begin
    exc = EXC_NONE;
    if (acting) begin
      if ((etype < EV_ADD) || (etype > EV_LIVE)) begin
        exc = EXC_BAD_TYPE;
      end else if (order_event && !is_add && !live) begin
        exc = EXC_UNKNOWN_ID;
      end else if (is_add && live) begin
        exc = EXC_DUPLICATE_ADD;
      end else if (((is_add || is_replace) && (qty == '0))
                || (is_reduce && ((qty == '0) || (qty > cur_entry.qty)))) begin
        exc = EXC_QTY_MISMATCH;
      end else if ((is_add || is_replace) && !book.price_ok) begin
        exc = EXC_PRICE_RANGE;
      end else if (is_add && !ram_free && !stash_free_any) begin
        exc = EXC_TABLE_FULL;
      end
    end
    accept = acting && order_event && (exc == EXC_NONE);
  end

  // New entry state
  always_comb begin
    rest_qty  = cur_entry.qty - qty;
    new_entry = cur_entry;
    if (is_add) begin
      new_entry.valid    = 1'b1;
      new_entry.epoch    = pipe.s[5].epoch;
      new_entry.book     = book_field(pipe.s[5].book);
      new_entry.side     = pipe.s[5].evt.side;
      new_entry.price    = pipe.s[5].evt.price;
      new_entry.qty      = qty;
      new_entry.order_id = pipe.s[5].evt.order_id;
    end else if (is_reduce) begin
      new_entry.qty   = rest_qty;
      new_entry.valid = rest_qty != '0;
    end else if (is_delete) begin
      new_entry.valid = 1'b0;
    end else if (is_replace) begin
      new_entry.price = pipe.s[5].evt.price;
      new_entry.qty   = qty;
    end
  end

  // Write the table, and the victim of a kick to the stash
  always_comb begin
    wr_loc       = is_add ? add_loc : cur_loc;
    kick         = accept && is_add && !ram_free && victim_ok;
    ram_we       = accept && !wr_loc.in_stash;
    ram_bank     = wr_loc.bank;
    ram_row      = wr_loc.row;
    ram_way      = wr_loc.way;
    ram_entry    = new_entry;

    stash_we     = accept && (wr_loc.in_stash || kick);
    stash_idx    = kick ? stash_free_idx : wr_loc.stash_idx;
    stash_entry  = kick ? victim_entry_q : new_entry;

    intent_valid = acting && order_event && !wr_loc.in_stash && (is_add ? !live : live);
    intent_bank  = wr_loc.bank;
    intent_row   = wr_loc.row;
    intent_kick  = acting && is_add && !live && !ram_free && victim_ok;
  end

  // Keep the writes of the four older slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < WRITE_AGE; k++) begin
        rec_q[k] <= '0;
      end
    end else begin
      rec_q[0].wrote <= accept;
      rec_q[0].loc   <= wr_loc;
      rec_q[0].entry <= new_entry;
      for (int unsigned k = 1; k < WRITE_AGE; k++) begin
        rec_q[k] <= rec_q[k-1];
      end
    end
  end

  // Drive the outcome and the level operation
  assign old_offset = OFFSET_W'(cur_entry.price - book.base);

  always_comb begin
    ord.exc       = exc;
    ord.ord_hit   = acting && order_event && live;
    ord.ord_loc   = wr_loc;
    ord.repl_ok   = accept && is_replace;
    ord.lvl_valid = 1'b0;
    ord.side      = cur_entry.side;
    ord.offset    = old_offset;
    ord.lvl_add   = 1'b0;
    ord.lvl_qty   = '0;
    ord.lvl_cnt   = 1'b0;

    if (accept) begin
      ord.lvl_valid = 1'b1;
      if (is_add) begin
        ord.side    = pipe.s[5].evt.side;
        ord.offset  = book.offset;
        ord.lvl_add = 1'b1;
        ord.lvl_qty = qty;
        ord.lvl_cnt = 1'b1;
      end else if (is_reduce) begin
        ord.lvl_qty = qty;
        ord.lvl_cnt = rest_qty == '0;
      end else begin
        ord.lvl_qty = cur_entry.qty;
        ord.lvl_cnt = 1'b1;
      end
    end

    // Second slot of an accepted REPLACE adds at the new price
    if (replace_add) begin
      ord.ord_loc = pipe.s[6].ord_loc;
      ord.side = pipe.s[6].side;
      ord.offset = book.offset;
      ord.lvl_add = 1'b1;
      ord.lvl_qty = qty;
      ord.lvl_cnt = 1'b1;
      ord.lvl_valid = pipe.s[6].valid && (pipe.s[6].kind == SLOT_EVENT)
                   && (pipe.s[6].evt.etype == EV_REPLACE) && pipe.s[6].repl_ok;
    end
  end

endmodule
