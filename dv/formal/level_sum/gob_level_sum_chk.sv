// Level sum checks against the live orders

module gob_level_sum_chk
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_done,
    input gob_slot_t                      slots      [     1:STAGES],
    input logic                           ord_valid,
    input logic                           ord_side,
    input logic           [ OFFSET_W-1:0] ord_offset,
    input logic                           ord_add,
    input logic           [    QTY_W-1:0] ord_qty,
    input logic                           ord_cnt,
    input logic                           level_valid,
    input gob_level_t                     old_level,
    input gob_level_t                     new_level,
    input logic           [    ROW_W-1:0] bank0      [     ORD_ROWS],
    input logic           [    ROW_W-1:0] bank1      [     ORD_ROWS],
    input logic           [    ROW_W-1:0] bank2      [     ORD_ROWS],
    input logic           [    ROW_W-1:0] bank3      [     ORD_ROWS],
    input gob_ord_entry_t                 stash      [STASH_ENTRIES],
    input logic           [LVL_ROW_W-1:0] bid_store  [     LVL_ROWS],
    input logic           [LVL_ROW_W-1:0] ask_store  [     LVL_ROWS]
);

  localparam int unsigned SIDES = 2 * NUM_BOOKS;
  localparam int unsigned SUM_W = QTY_W + 8;
  localparam int unsigned NUM_W = CNT_W + 8;

  typedef struct packed {
    logic [SUM_W-1:0] qty;
    logic [NUM_W-1:0] num;
  } sum_t;

  typedef struct packed {
    logic               side;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   qty;
  } order_t;

  localparam int unsigned KEY_W = BOOK_W + ORDER_ID_W;
  localparam int unsigned LEVEL_KEY_W = BOOK_W + 1 + OFFSET_W;

  order_t             orders_live  [logic   [      KEY_W-1:0]];
  logic               event_bad_q;
  logic               second_bad_q;
  logic               table_bad_q;

  sum_t               commit_q     [SIDES];
  sum_t               written_q    [SIDES];
  sum_t               pending      [SIDES];
  sum_t               replaced     [SIDES];
  sum_t               orders       [SIDES];
  sum_t               stored       [SIDES];
  logic   [SIDES-1:0] busy;
  logic   [SIDES-1:0] excluded_q;
  logic   [SIDES-1:0] excluded;

  sum_t               plain        [logic   [LEVEL_KEY_W-1:0]];
  logic               clamp_bad_q;

  function automatic sum_t step(input sum_t sum, input logic add, input logic [QTY_W-1:0] qty,
                                input logic cnt);
    sum_t next;
    next.qty = add ? sum.qty + SUM_W'(qty) : sum.qty - SUM_W'(qty);
    next.num = add ? sum.num + NUM_W'(cnt) : sum.num - NUM_W'(cnt);
    return next;
  endfunction

  function automatic sum_t add_level(input sum_t sum, input gob_level_t level);
    sum_t next;
    next.qty = sum.qty + SUM_W'(level.qty);
    next.num = sum.num + NUM_W'(level.count);
    return next;
  endfunction

  function automatic int unsigned side_index(input logic [BOOK_W-1:0] book, input logic side);
    return 2 * int'(book) + int'(side);
  endfunction

  // Follow the committed and the written operations of every book side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SIDES; i++) begin
        commit_q[i]  <= '0;
        written_q[i] <= '0;
      end
    end else begin
      if (ord_valid) begin
        commit_q[side_index(slots[5].book, ord_side)] <=
            step(commit_q[side_index(slots[5].book, ord_side)], ord_add, ord_qty, ord_cnt);
      end
      if (level_valid) begin
        written_q[side_index(
            slots[11].book, slots[11].side
        )].qty <= written_q[side_index(
            slots[11].book, slots[11].side
        )].qty + SUM_W'(new_level.qty) - SUM_W'(old_level.qty);
        written_q[side_index(
            slots[11].book, slots[11].side
        )].num <= written_q[side_index(
            slots[11].book, slots[11].side
        )].num + NUM_W'(new_level.count) - NUM_W'(old_level.count);
      end
    end
  end

  // Add up each level's committed operations without clamps and check every reduce against it
  always @(posedge clk) begin
    logic [LEVEL_KEY_W-1:0] key;
    sum_t                   prior;
    if (!rst_n) begin
      plain.delete();
      clamp_bad_q <= 1'b0;
    end else begin
      clamp_bad_q <= 1'b0;
      if (slots[6].valid && slots[6].tracked && slots[6].kind == SLOT_EVENT
          && (slots[6].evt.etype == EV_CLEAR || slots[6].evt.etype == EV_LIVE)) begin
        foreach (plain[k]) begin
          if (k[LEVEL_KEY_W-1-:BOOK_W] == slots[6].book) plain.delete(k);
        end
      end
      if (slots[5].valid && slots[5].tracked && ord_valid) begin
        key   = {slots[5].book, ord_side, ord_offset};
        prior = plain.exists(key) ? plain[key] : '0;
        if (!ord_add && !excluded[side_index(slots[5].book, ord_side)]) begin
          clamp_bad_q <= SUM_W'(ord_qty) > prior.qty || NUM_W'(ord_cnt) > prior.num
                      || (NUM_W'(ord_cnt) == prior.num && SUM_W'(ord_qty) != prior.qty);
        end
        plain[key] = step(prior, ord_add, ord_qty, ord_cnt);
      end
    end
  end

  // Drop a book from the check once a CLEAR, LIVE, engine slot, overflow or far level reaches it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excluded_q <= '0;
    end else begin
      excluded_q <= excluded;
      if (slots[6].valid && slots[6].tracked && slots[6].kind == SLOT_EVENT
          && (slots[6].evt.etype == EV_CLEAR || slots[6].evt.etype == EV_LIVE)) begin
        excluded_q[side_index(slots[6].book, SIDE_BID)] <= 1'b1;
        excluded_q[side_index(slots[6].book, SIDE_ASK)] <= 1'b1;
      end
      if (slots[6].valid && slots[6].kind == SLOT_ENGINE) begin
        excluded_q[side_index(slots[6].eng.book, SIDE_BID)] <= 1'b1;
        excluded_q[side_index(slots[6].eng.book, SIDE_ASK)] <= 1'b1;
      end
    end
  end

  // Drop a side in the cycle its saturated or far level shows in the written sum
  always_comb begin
    excluded = excluded_q;
    if (slots[12].valid && slots[12].tracked
        && (slots[12].lvl_overflow || slots[12].far_full)) begin
      excluded[side_index(slots[12].book, slots[12].side)] = 1'b1;
    end
  end

  // Sum the slots between the two points and the REPLACE still owed its REPLACE_ADD
  always_comb begin
    for (int unsigned i = 0; i < SIDES; i++) begin
      pending[i]  = '0;
      replaced[i] = '0;
    end
    busy = '0;
    for (int unsigned k = 6; k <= 11; k++) begin
      if (slots[k].valid && slots[k].tracked && slots[k].lvl_valid) begin
        pending[side_index(
          slots[k].book, slots[k].side
        )] = step(
          pending[side_index(
            slots[k].book, slots[k].side
          )],
          slots[k].lvl_add,
          slots[k].lvl_qty,
          slots[k].lvl_cnt
        );
        busy[side_index(slots[k].book, slots[k].side)] = 1'b1;
      end
    end
    if (slots[6].valid && slots[6].tracked && slots[6].kind == SLOT_EVENT
        && slots[6].evt.etype == EV_REPLACE && slots[6].repl_ok) begin
      replaced[side_index(slots[6].book, slots[6].side)].qty = SUM_W'(slots[6].evt.qty);
      replaced[side_index(slots[6].book, slots[6].side)].num = NUM_W'(1);
      busy[side_index(slots[6].book, slots[6].side)] = 1'b1;
    end
  end

  // Sum the live orders in the banks and the stash
  always_comb begin
    gob_ord_entry_t entry;
    logic [ROW_W-1:0] row;
    for (int unsigned i = 0; i < SIDES; i++) begin
      orders[i] = '0;
    end
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      for (int unsigned r = 0; r < ORD_ROWS; r++) begin
        case (b)
          0: row = bank0[r];
          1: row = bank1[r];
          2: row = bank2[r];
          default: row = bank3[r];
        endcase
        for (int unsigned w = 0; w < ORD_WAYS; w++) begin
          entry = row[w*ORD_ENTRY_W+:ORD_ENTRY_W];
          if (entry.valid && entry.book < 9'(NUM_BOOKS)) begin
            orders[side_index(BOOK_W'(entry.book), entry.side)] =
                step(orders[side_index(BOOK_W'(entry.book), entry.side)], 1'b1, entry.qty, 1'b1);
          end
        end
      end
    end
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      entry = stash[idx];
      if (entry.valid && entry.book < 9'(NUM_BOOKS)) begin
        orders[side_index(BOOK_W'(entry.book), entry.side)] =
            step(orders[side_index(BOOK_W'(entry.book), entry.side)], 1'b1, entry.qty, 1'b1);
      end
    end
  end

  // Sum the levels in the store, row {ring row, book}
  always_comb begin
    for (int unsigned i = 0; i < SIDES; i++) begin
      stored[i] = '0;
    end
    for (int unsigned r = 0; r < LVL_ROWS; r++) begin
      for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
        stored[side_index(BOOK_W'(r%NUM_BOOKS), SIDE_BID)] =
            add_level(stored[side_index(BOOK_W'(r%NUM_BOOKS), SIDE_BID)],
                      bid_store[r][lane*LEVEL_W+:LEVEL_W]);
        stored[side_index(BOOK_W'(r%NUM_BOOKS), SIDE_ASK)] =
            add_level(stored[side_index(BOOK_W'(r%NUM_BOOKS), SIDE_ASK)],
                      ask_store[r][lane*LEVEL_W+:LEVEL_W]);
      end
    end
  end

  // Hold every live order as its events leave S5 and compare the table with them
  always @(posedge clk) begin
    logic           [KEY_W-1:0] key;
    logic           [KEY_W-1:0] seen  [$];
    gob_ord_entry_t             entry;
    logic           [ROW_W-1:0] row;
    order_t                     held;
    int unsigned                found;
    int unsigned                live;
    logic                       ok;
    if (!rst_n) begin
      orders_live.delete();
      event_bad_q  <= 1'b0;
      second_bad_q <= 1'b0;
      table_bad_q  <= 1'b0;
    end else begin
      // Compare the table contents before this edge
      ok    = 1'b1;
      found = 0;
      seen.delete();
      for (int unsigned place = 0; place < ORD_ENTRIES + STASH_ENTRIES; place++) begin
        if (place < ORD_ENTRIES) begin
          case (place / (ORD_ROWS * ORD_WAYS))
            0: row = bank0[(place/ORD_WAYS)%ORD_ROWS];
            1: row = bank1[(place/ORD_WAYS)%ORD_ROWS];
            2: row = bank2[(place/ORD_WAYS)%ORD_ROWS];
            default: row = bank3[(place/ORD_WAYS)%ORD_ROWS];
          endcase
          entry = row[(place%ORD_WAYS)*ORD_ENTRY_W+:ORD_ENTRY_W];
        end else begin
          entry = stash[place-ORD_ENTRIES];
        end
        if (entry.valid && entry.book < 9'(NUM_BOOKS) && !excluded[side_index(
                BOOK_W'(entry.book), SIDE_BID
            )]) begin
          key = {BOOK_W'(entry.book), entry.order_id};
          foreach (seen[k]) begin
            if (seen[k] == key) ok = 1'b0;
          end
          seen.push_back(key);
          if (!orders_live.exists(key)) begin
            ok = 1'b0;
          end else begin
            held = orders_live[key];
            if (held.side != entry.side || held.price != entry.price || held.qty != entry.qty) begin
              ok = 1'b0;
            end
            found++;
          end
        end
      end
      live = 0;
      foreach (orders_live[k]) begin
        if (!excluded[side_index(k[KEY_W-1-:BOOK_W], SIDE_BID)]) live++;
      end
      table_bad_q  <= init_done && (!ok || found != live);

      // Check the REPLACE_ADD against the order its REPLACE left
      second_bad_q <= 1'b0;
      if (slots[5].valid && slots[5].tracked && slots[5].kind == SLOT_REPLACE_ADD
          && !excluded[side_index(
              slots[5].book, SIDE_BID
          )]) begin
        key = {slots[5].book, slots[5].evt.order_id};
        if (slots[6].valid && slots[6].tracked && slots[6].kind == SLOT_EVENT
            && slots[6].evt.etype == EV_REPLACE && slots[6].repl_ok) begin
          held = orders_live.exists(key) ? orders_live[key] : '0;
          second_bad_q <= !ord_valid || !orders_live.exists(
              key
          ) || ord_side != held.side || !ord_add || ord_qty != held.qty || !ord_cnt;
        end else begin
          second_bad_q <= ord_valid;
        end
      end

      // Check the event's level operation against its order, then apply the event
      event_bad_q <= 1'b0;
      if (slots[5].valid && slots[5].tracked && slots[5].kind == SLOT_EVENT && ord_valid) begin
        key  = {slots[5].book, slots[5].evt.order_id};
        held = orders_live.exists(key) ? orders_live[key] : '0;
        case (slots[5].evt.etype)
          EV_ADD: begin
            event_bad_q <= orders_live.exists(
                key
            ) || ord_side != slots[5].evt.side || !ord_add || ord_qty != slots[5].evt.qty ||
                !ord_cnt;
            held.side = slots[5].evt.side;
            held.price = slots[5].evt.price;
            held.qty = slots[5].evt.qty;
            orders_live[key] = held;
          end
          EV_CANCEL, EV_EXECUTE: begin
            event_bad_q <= !orders_live.exists(
                key
            ) || ord_side != held.side || ord_add || ord_qty != slots[5].evt.qty ||
                slots[5].evt.qty > held.qty || ord_cnt != (slots[5].evt.qty == held.qty);
            held.qty = held.qty - slots[5].evt.qty;
            if (held.qty == '0) begin
              orders_live.delete(key);
            end else begin
              orders_live[key] = held;
            end
          end
          EV_DELETE: begin
            event_bad_q <= !orders_live.exists(
                key
            ) || ord_side != held.side || ord_add || ord_qty != held.qty || !ord_cnt;
            orders_live.delete(key);
          end
          default: begin
            event_bad_q <= !orders_live.exists(
                key
            ) || ord_side != held.side || ord_add || ord_qty != held.qty || !ord_cnt;
            held.price = slots[5].evt.price;
            held.qty = slots[5].evt.qty;
            orders_live[key] = held;
          end
        endcase
        if (excluded[side_index(slots[5].book, SIDE_BID)]) begin
          event_bad_q <= 1'b0;
        end
      end
    end
  end

  // Match each level operation with the change of its order
  a_event_op :
  assert property (@(posedge clk) disable iff (!rst_n) !event_bad_q);

  a_second_op :
  assert property (@(posedge clk) disable iff (!rst_n) !second_bad_q);

  // Never take more than a level holds, nor empty its count while quantity is left
  a_no_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) !clamp_bad_q);

  // Keep every level operation inside the window where no far store is built
  if (!FAR_LEVELS) begin : g_window
    a_op_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      slots[5].valid && slots[5].tracked && ord_valid |-> ord_offset < OFFSET_W'(WIN_TICKS));
  end

  // Keep each live order in the table once, with its values
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !table_bad_q);

  for (genvar i = 0; i < SIDES; i++) begin : g_side
    // Check the table against the committed operations
    a_table :
    assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !excluded[i] |-> orders[i].qty == commit_q[i].qty + replaced[i].qty
                                    && orders[i].num == commit_q[i].num + replaced[i].num);

    // Carry every committed operation to the level store
    a_pipe :
    assert property (@(posedge clk) disable iff (!rst_n)
      !excluded[i] |-> commit_q[i].qty == written_q[i].qty + pending[i].qty
                         && commit_q[i].num == written_q[i].num + pending[i].num);

    a_store :
    assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !excluded[i] |-> stored[i] == written_q[i]);

    // Match the level sums with the live orders while no slot of the side is in flight
    a_quiet_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !excluded[i] && !busy[i] |-> stored[i] == orders[i]);
  end

endmodule
