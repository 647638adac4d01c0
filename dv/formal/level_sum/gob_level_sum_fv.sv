// Level sum proof harness

// Keep quantities small and look for the engine under either key constraint
`ifdef LEVEL_SUM_COLLIDE
`define LEVEL_SUM_SMALL_QTY
`define LEVEL_SUM_ENGINE_COVERS
`endif
`ifdef LEVEL_SUM_EARLY
`define LEVEL_SUM_SMALL_QTY
`define LEVEL_SUM_ENGINE_COVERS
`endif

module gob_level_sum_fv
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
#(
    parameter int unsigned ID_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Event input, built into a beat below
    input logic              beat_valid,
    input logic [       3:0] beat_etype,
    input logic              beat_side,
    input logic [BOOK_W-1:0] beat_book,
    input logic [  ID_W-1:0] beat_id,
    input logic [RING_W-1:0] beat_tick,
    input logic [ QTY_W-1:0] beat_qty,

    // Order and book side under watch, held for the whole trace
    input logic [BOOK_W-1:0] watch_book,
    input logic [  ID_W-1:0] watch_id,
    input logic              watch_side,

    // First cycle of a start from a filled table, driven by the proof script
    input logic preload_step
);

  localparam int unsigned SUM_W = QTY_W + 5;
  localparam int unsigned NUM_W = CNT_W + 5;
  localparam int unsigned PLACES = ORD_ENTRIES + STASH_ENTRIES;

  gob_evt_if evt_bus ();
  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_bookst_if bookst_bus ();
  gob_ord_if ord_bus ();
  gob_level_if level_bus ();
  gob_refill_if refill_bus ();
  gob_stat_if stat_bus ();
  gob_eng_if eng_bus ();
  gob_claim_if claim_bus ();
  gob_clear_if clear_bus ();

  typedef struct packed {
    logic               live;
    logic               side;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   qty;
  } order_t;

  logic                          first_q = 1'b1;
  logic           [         1:0] rst_hist_q = 2'b11;
  logic                          tready_q;
  logic                          evt_valid_q;
  gob_event_t                    beat;
  gob_event_t                    evt_q;
  logic                          table_done;

  logic           [  BOOK_W-1:0] watch_book_q;
  logic           [    ID_W-1:0] watch_id_q;
  logic                          watch_side_q;

  logic                          key_s5;
  logic                          key_s6;
  logic                          event_s5;
  logic                          second_s5;
  logic                          replaced_s6;
  order_t                        order_q;
  logic                          expect_ok;
  logic                          expect_side;
  logic           [OFFSET_W-1:0] expect_offset;
  logic                          expect_add;
  logic           [   QTY_W-1:0] expect_qty;
  logic                          expect_cnt;

  logic           [   ROW_W-1:0] bank_row           [ORD_BANKS] [ORD_ROWS];
  gob_ord_entry_t                entries            [   PLACES];
  logic           [  PLACES-1:0] key_match;
  logic           [  PLACES-1:0] key_wrong;

  logic           [   SUM_W-1:0] commit_qty_q;
  logic           [   NUM_W-1:0] commit_num_q;
  logic           [   SUM_W-1:0] replace_qty;
  logic           [   NUM_W-1:0] replace_num;
  logic           [   SUM_W-1:0] table_qty;
  logic           [   NUM_W-1:0] table_num;
  gob_level_t                    table_level        [WIN_TICKS];

  logic                          op_s5;
  logic                          side_op_s5;
  gob_level_t                    level_q            [WIN_TICKS];
  gob_level_t                    level_old;
  gob_level_t                    level_new;
  logic                          level_clamp;
  logic                          level_saturate;
  logic                          saturated_q;
  logic           [   SUM_W-1:0] level_qty;
  logic           [   NUM_W-1:0] level_num;
  logic                          level_ticks;

  // Start in reset, held for two cycles
  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    rst_hist_q <= {rst_hist_q[0], rst_n};
  end

  always_comb begin
    assume (!first_q || !rst_n);
  end

  always_comb begin
    assume (!rst_n || rst_hist_q != 2'b10);
  end

  // Hold the watched order and book side
  always_ff @(posedge clk) begin
    watch_book_q <= watch_book;
    watch_id_q   <= watch_id;
    watch_side_q <= watch_side;
  end

  always_comb begin
    assume (watch_book == watch_book_q && watch_id == watch_id_q && watch_side == watch_side_q);
  end

  // Build order events only, with prices in the window
  always_comb begin
    assume (beat_etype >= EV_ADD && beat_etype <= EV_REPLACE);
  end

  always_comb begin
    beat          = '0;
    beat.etype    = beat_etype;
    beat.side     = beat_side;
    beat.locate   = LOCATE_W'(beat_book);
    beat.order_id = ORDER_ID_W'(beat_id);
    beat.price    = PRICE_W'(beat_tick);
`ifdef LEVEL_SUM_SMALL_QTY
    beat.qty = QTY_W'(beat_qty[3:0]);
`else
    beat.qty = beat_qty;
`endif
  end

`ifdef LEVEL_SUM_COLLIDE
  // Draw every order from 18 keys whose candidate rows meet in banks 0 to 2
  // At the formal size a bank has two rows, so nine ADDs of these keys fill the eight candidate
  // slots of a key and reach the stash, and the displacement engine then meets full buckets. The
  // keys follow from gob_ordtab_hash with the locate equal to the book. Quantities are kept
  // below 16 as well, which keeps the sums narrow.
  localparam logic [NUM_BOOKS*32-1:0] COLLIDE_KEYS = 128'h0400_0241_0000_0000_2027_2000_2127_2400;

  always_comb begin
    assume (COLLIDE_KEYS[{beat_book, beat_id}]);
  end

`endif
`ifdef LEVEL_SUM_EARLY
  // Put every order in book 0 under one of 12 keys that share all four candidate rows, at two
  // ticks and with quantities below 4
  // The first eight ADDs of distinct keys fill every candidate slot, so the ninth reaches the
  // stash as early as the pipeline allows, and only a DELETE or a full reduce frees a slot for
  // the displacement engine.
  localparam logic [255:0] EARLY_KEYS = (256'd1 << 14) | (256'd1 << 22) | (256'd1 << 39)
      | (256'd1 << 49) | (256'd1 << 50) | (256'd1 << 65) | (256'd1 << 68) | (256'd1 << 70)
      | (256'd1 << 81) | (256'd1 << 95) | (256'd1 << 105) | (256'd1 << 109);

  always_comb begin
    assume (beat_book == '0 && watch_book == '0 && EARLY_KEYS[8'(beat_id)]);
    assume (beat_tick < RING_W'(2) && beat_qty < QTY_W'(4));
  end

`ifdef LEVEL_SUM_PREFIX
  // Open with ADDs of eight distinct early keys, one on every cycle that takes a beat
  // These fill the eight candidate slots, so the ninth event of a new key is the first that
  // can reach the stash. Side, tick and quantity stay free, and every later beat is free.
  localparam logic [7:0] PREFIX_KEYS[8] = '{8'd14, 8'd22, 8'd39, 8'd49, 8'd50, 8'd65, 8'd68, 8'd70};

  logic [3:0] prefix_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_count_q <= '0;
    end else if (beat_valid && tready_q && !prefix_count_q[3]) begin
      prefix_count_q <= prefix_count_q + 1'b1;
    end
  end

  always_comb begin
    if (!prefix_count_q[3]) begin
      assume (beat_valid && beat_etype == EV_ADD && 8'(beat_id) == PREFIX_KEYS[prefix_count_q[2:0]]);
    end
  end

`endif
`endif
  // Model the ingress handshake, tready registered from the issue plan
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q    <= 1'b0;
      evt_valid_q <= 1'b0;
    end else begin
      tready_q    <= table_done && evt_bus.accept_next;
      evt_valid_q <= beat_valid && tready_q;
    end
  end

  always_ff @(posedge clk) begin
    evt_q <= beat;
  end

  assign evt_bus.valid = evt_valid_q;
  assign evt_bus.evt = evt_q;
  assign evt_bus.beat_accept = beat_valid && tready_q;
  assign evt_bus.replace_accept = beat_valid && tready_q && beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept = 1'b0;
  assign evt_bus.held_not_clear = beat_valid && !tready_q;
  assign evt_bus.steal = 1'b0;

  // Keep the engines and park queues idle, because no CLEAR is sent
  assign eng_bus.req = '0;
  assign eng_bus.cmd = '{default: '0};
  assign claim_bus.claim_req = '0;
  assign claim_bus.claim_book = '{default: '0};
  assign claim_bus.release_queue = '0;
  assign clear_bus.release_queue = '0;

  // Resolve the book from the locate, every book tracked, base at zero
  assign book_bus.tracked = 1'b1;
  assign book_bus.book = pipe.s[3].evt.locate[BOOK_W-1:0];
  assign book_bus.gap = 1'b0;
  assign book_bus.base = '0;
  assign book_bus.offset = OFFSET_W'(pipe.s[5].evt.price);
  assign book_bus.price_ok = pipe.s[5].evt.price < WIN_TICKS;

  // Hold every epoch, because no CLEAR is issued
  assign bookst_bus.epoch_s3 = '0;
  assign bookst_bus.state_s12 = ST_LIVE;
  assign bookst_bus.state_changed_s12 = 1'b0;
  assign bookst_bus.quiet_s12 = 1'b0;
  assign bookst_bus.sweep_epoch = '0;

  assign refill_bus.req = 1'b0;
  assign refill_bus.side = 1'b0;
  assign refill_bus.book = '0;
  assign refill_bus.rrow = '0;

  // Units under proof
  gob_hazard u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(table_done),
      .evt      (evt_bus.hazard),
      .eng      (eng_bus.hazard),
      .claim    (claim_bus.hazard),
      .clear    (clear_bus.hazard),
      .pipe     (pipe.hazard),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.reader),
      .ord      (ord_bus.reader),
      .level    (level_bus.reader),
      .stat     (stat_bus.hazard)
  );

  gob_ordtab u_ordtab (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.ordtab),
      .ord      (ord_bus.ordtab),
      .stat     (stat_bus.ordtab),
      .init_done(table_done)
  );

  // Leave the level store out, which the level update proof covers
  assign level_bus.valid = 1'b0;
  assign level_bus.old_level = '0;
  assign level_bus.new_level = '0;
  assign level_bus.overflow = 1'b0;
  assign level_bus.far_full = 1'b0;

  // Hold the watched order as the events leave S5
  assign key_s5 = pipe.s[5].valid && pipe.s[5].tracked && pipe.s[5].book == watch_book_q
               && pipe.s[5].evt.order_id == ORDER_ID_W'(watch_id_q);
  assign key_s6 = pipe.s[6].valid && pipe.s[6].tracked && pipe.s[6].book == watch_book_q
               && pipe.s[6].evt.order_id == ORDER_ID_W'(watch_id_q);
  assign event_s5 = key_s5 && pipe.s[5].kind == SLOT_EVENT;
  assign second_s5 = key_s5 && pipe.s[5].kind == SLOT_REPLACE_ADD;
  assign replaced_s6 = key_s6 && pipe.s[6].kind == SLOT_EVENT
                    && pipe.s[6].evt.etype == EV_REPLACE && pipe.s[6].repl_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q <= '0;
    end else if (event_s5 && ord_bus.lvl_valid) begin
      case (pipe.s[5].evt.etype)
        EV_ADD: begin
          order_q.live  <= 1'b1;
          order_q.side  <= pipe.s[5].evt.side;
          order_q.price <= pipe.s[5].evt.price;
          order_q.qty   <= pipe.s[5].evt.qty;
        end
        EV_CANCEL, EV_EXECUTE: begin
          order_q.qty  <= order_q.qty - pipe.s[5].evt.qty;
          order_q.live <= order_q.qty != pipe.s[5].evt.qty;
        end
        EV_DELETE: begin
          order_q.live <= 1'b0;
        end
        default: begin
          order_q.price <= pipe.s[5].evt.price;
          order_q.qty   <= pipe.s[5].evt.qty;
        end
      endcase
    end
  end

  // Expect the level operation of the event from the held order
  always_comb begin
    expect_ok     = order_q.live;
    expect_side   = order_q.side;
    expect_offset = OFFSET_W'(order_q.price);
    expect_add    = 1'b0;
    expect_qty    = order_q.qty;
    expect_cnt    = 1'b1;
    case (pipe.s[5].evt.etype)
      EV_ADD: begin
        expect_ok     = !order_q.live;
        expect_side   = pipe.s[5].evt.side;
        expect_offset = OFFSET_W'(pipe.s[5].evt.price);
        expect_add    = 1'b1;
        expect_qty    = pipe.s[5].evt.qty;
      end
      EV_CANCEL, EV_EXECUTE: begin
        expect_ok  = order_q.live && pipe.s[5].evt.qty <= order_q.qty;
        expect_qty = pipe.s[5].evt.qty;
        expect_cnt = pipe.s[5].evt.qty == order_q.qty;
      end
      default: begin
      end
    endcase
  end

  // Find the watched order in the banks and the stash
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_bank_rows
    for (genvar r = 0; r < ORD_ROWS; r++) begin : g_row
      assign bank_row[b][r] = u_ordtab.g_bank[b].u_ram.g_flops.mem[r];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      for (int unsigned r = 0; r < ORD_ROWS; r++) begin
        for (int unsigned w = 0; w < ORD_WAYS; w++) begin
          entries[(b*ORD_ROWS+r)*ORD_WAYS+w] = bank_row[b][r][w*ORD_ENTRY_W+:ORD_ENTRY_W];
        end
      end
    end
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      entries[ORD_ENTRIES+idx] = u_ordtab.stash_entries[idx];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < PLACES; e++) begin
      key_match[e] = entries[e].valid && entries[e].epoch == '0 && entries[e].book ==
          book_field(watch_book_q) && entries[e].order_id == ORDER_ID_W'(watch_id_q);
      key_wrong[e] = key_match[e]
                  && (entries[e].side != order_q.side || entries[e].price != order_q.price
                      || entries[e].qty != order_q.qty);
    end
  end

`ifdef LEVEL_SUM_JOIN
  `define LEVEL_SUM_NO_ORDER
`endif
`ifdef LEVEL_SUM_TABLE_ONLY
  `define LEVEL_SUM_NO_ORDER
`endif
`ifndef LEVEL_SUM_NO_ORDER
  // Match each level operation of the watched order with its change
  a_event_op :
  assert property (@(posedge clk)
    !rst_n || !event_s5 || !ord_bus.lvl_valid
    || (expect_ok && ord_bus.side == expect_side && ord_bus.offset == expect_offset
        && ord_bus.lvl_add == expect_add && ord_bus.lvl_qty == expect_qty
        && ord_bus.lvl_cnt == expect_cnt));

  a_second_op :
  assert property (@(posedge clk)
    !rst_n || !second_s5
    || (ord_bus.lvl_valid == replaced_s6
        && (!replaced_s6
            || (order_q.live && ord_bus.side == order_q.side
                && ord_bus.offset == OFFSET_W'(order_q.price) && ord_bus.lvl_add
                && ord_bus.lvl_qty == order_q.qty && ord_bus.lvl_cnt))));

  // Keep the watched order in the table once, with the held values
  a_entry_once :
  assert property (@(posedge clk)
    !rst_n || !table_done
    || ((key_match & (key_match - PLACES'(1))) == '0 && (key_match != '0) == order_q.live));

  a_entry_value :
  assert property (@(posedge clk) !rst_n || !table_done || key_wrong == '0);

`endif

  // Add each level operation as the order table commits it at S5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_qty_q <= '0;
      commit_num_q <= '0;
    end else if (ord_bus.lvl_valid && pipe.s[5].book == watch_book_q
                 && ord_bus.side == watch_side_q) begin
      if (ord_bus.lvl_add) begin
        commit_qty_q <= commit_qty_q + SUM_W'(ord_bus.lvl_qty);
        commit_num_q <= commit_num_q + NUM_W'(ord_bus.lvl_cnt);
      end else begin
        commit_qty_q <= commit_qty_q - SUM_W'(ord_bus.lvl_qty);
        commit_num_q <= commit_num_q - NUM_W'(ord_bus.lvl_cnt);
      end
    end
  end

`ifdef LEVEL_SUM_PRELOAD
  `define LEVEL_SUM_TABLE_SUM
`endif
`ifdef LEVEL_SUM_START
  `define LEVEL_SUM_TABLE_SUM
`endif
`ifdef LEVEL_SUM_DIRECT
  `define LEVEL_SUM_TABLE_SUM
`endif
`ifdef LEVEL_SUM_DIRECT
  // Count the new order of an accepted REPLACE whose second slot is still at S5
  // The table takes the new price and quantity with the REPLACE, one cycle before its
  // REPLACE_ADD reports the level operation.
  always_comb begin
    replace_qty = '0;
    replace_num = '0;
    if (pipe.s[6].valid && pipe.s[6].tracked && pipe.s[6].kind == SLOT_EVENT
        && pipe.s[6].evt.etype == EV_REPLACE && pipe.s[6].repl_ok
        && pipe.s[6].book == watch_book_q && pipe.s[6].side == watch_side_q) begin
      replace_qty = SUM_W'(pipe.s[6].evt.qty);
      replace_num = NUM_W'(1);
    end
  end

`endif
`ifdef LEVEL_SUM_TABLE_SUM
  // Sum the live orders of the watched side, bank entries and stash
  function automatic logic live_here(input gob_ord_entry_t entry, input logic [BOOK_W-1:0] book,
                                     input logic side);
    return entry.valid && entry.epoch == '0 && entry.book == book_field(book) && entry.side == side;
  endfunction

  always_comb begin
    table_qty = '0;
    table_num = '0;
    for (int unsigned e = 0; e < PLACES; e++) begin
      if (live_here(entries[e], watch_book_q, watch_side_q)) begin
        table_qty = table_qty + SUM_W'(entries[e].qty);
        table_num = table_num + NUM_W'(1);
      end
    end
  end

  // Sum the same orders by tick
  always_comb begin
    table_level = '{default: '0};
    for (int unsigned e = 0; e < PLACES; e++) begin
      if (live_here(entries[e], watch_book_q, watch_side_q)) begin
        table_level[entries[e].price[RING_W-1:0]].qty =
            table_level[entries[e].price[RING_W-1:0]].qty + entries[e].qty;
        table_level[entries[e].price[RING_W-1:0]].count =
            table_level[entries[e].price[RING_W-1:0]].count + CNT_W'(1);
      end
    end
  end

`endif
`ifdef LEVEL_SUM_DIRECT
  // Check the table against the committed operations
  a_table :
  assert property (@(posedge clk)
    !rst_n || !table_done
    || (table_qty == commit_qty_q + replace_qty && table_num == commit_num_q + replace_num));

`endif

`ifdef LEVEL_SUM_JOIN
  // Apply the side's level operations one at a time, as the level update proof states them
  assign op_s5 = pipe.s[5].valid && pipe.s[5].tracked && ord_bus.lvl_valid;
  assign side_op_s5 = op_s5 && pipe.s[5].book == watch_book_q && ord_bus.side == watch_side_q;

  always_comb begin
    logic [QTY_W:0] qty_wide;
    logic [CNT_W:0] count_wide;
    level_old      = level_q[ord_bus.offset[RING_W-1:0]];
    level_clamp    = 1'b0;
    level_saturate = 1'b0;
    if (ord_bus.lvl_add) begin
      qty_wide        = (QTY_W + 1)'(level_old.qty) + (QTY_W + 1)'(ord_bus.lvl_qty);
      count_wide      = (CNT_W + 1)'(level_old.count) + (CNT_W + 1)'(ord_bus.lvl_cnt);
      level_saturate  = qty_wide[QTY_W] || count_wide[CNT_W];
      level_new.qty   = qty_wide[QTY_W] ? '1 : qty_wide[QTY_W-1:0];
      level_new.count = count_wide[CNT_W] ? '1 : count_wide[CNT_W-1:0];
    end else begin
      level_clamp = ord_bus.lvl_qty > level_old.qty || CNT_W'(ord_bus.lvl_cnt) > level_old.count;
      level_new.qty = level_clamp ? '0 : level_old.qty - ord_bus.lvl_qty;
      level_new.count = level_clamp ? '0 : level_old.count - CNT_W'(ord_bus.lvl_cnt);
    end
    if (level_new.count == '0) begin
      level_new = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q     <= '{default: '0};
      saturated_q <= 1'b0;
    end else if (side_op_s5) begin
      level_q[ord_bus.offset[RING_W-1:0]] <= level_new;
      saturated_q <= saturated_q || level_saturate;
    end
  end

  always_comb begin
    level_qty = '0;
    level_num = '0;
    for (int unsigned tick = 0; tick < WIN_TICKS; tick++) begin
      level_qty = level_qty + SUM_W'(level_q[tick].qty);
      level_num = level_num + NUM_W'(level_q[tick].count);
    end
  end

  // Keep every level operation on a tracked slot inside the window
  a_op_window :
  assert property (@(posedge clk) !rst_n || !op_s5 || ord_bus.offset < OFFSET_W'(WIN_TICKS));

  // Never take more than a level holds, nor empty its count while quantity is left
  a_no_clamp :
  assert property (@(posedge clk)
    !rst_n || !side_op_s5 || ord_bus.lvl_add
    || (!level_clamp && (level_new.count != '0 || level_old.qty == ord_bus.lvl_qty)));

  // Match the levels of the side with the committed operations until a level saturates
  a_levels :
  assert property (@(posedge clk)
    !rst_n || saturated_q || (level_qty == commit_qty_q && level_num == commit_num_q));

`ifdef LEVEL_SUM_START
  // Match every level with the live orders at its tick, but the new tick of an open REPLACE
  always_comb begin
    level_ticks = 1'b1;
    for (int unsigned tick = 0; tick < WIN_TICKS; tick++) begin
      if (level_q[tick] != table_level[tick]) begin
        level_ticks = 1'b0;
      end
    end
    if (pipe.s[6].valid && pipe.s[6].tracked && pipe.s[6].kind == SLOT_EVENT
        && pipe.s[6].evt.etype == EV_REPLACE && pipe.s[6].repl_ok
        && pipe.s[6].book == watch_book_q && pipe.s[6].side == watch_side_q) begin
      level_ticks = 1'b1;
    end
  end

  a_level_ticks :
  assert property (@(posedge clk) !rst_n || !table_done || saturated_q || level_ticks);

`endif

`endif

`ifdef LEVEL_SUM_EARLY
  // Find the four candidate rows that every early key shares
  logic [ORD_ROW_AW-1:0] early_row   [ORD_BANKS];
  logic                  early_shape;

  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_early_row
    gob_ordtab_hash #(
        .BANK(b)
    ) u_early_hash (
        .locate  ('0),
        .order_id(ORDER_ID_W'(14)),
        .row     (early_row[b])
    );
  end

  function automatic logic early_entry(input gob_ord_entry_t entry);
    return entry.epoch == '0 && entry.book == '0 && entry.order_id < ORDER_ID_W'(256)
        && EARLY_KEYS[entry.order_id[7:0]] && entry.price < PRICE_W'(2) && entry.qty != '0
        && entry.qty < QTY_W'(4);
  endfunction

  // Check the shape of every live entry, in its own rows and held once
  always_comb begin
    early_shape = 1'b1;
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      for (int unsigned r = 0; r < ORD_ROWS; r++) begin
        for (int unsigned w = 0; w < ORD_WAYS; w++) begin
          if (entries[(b*ORD_ROWS+r)*ORD_WAYS+w].valid && ORD_ROW_AW'(r) != early_row[b]) begin
            early_shape = 1'b0;
          end
        end
      end
    end
    for (int unsigned e = 0; e < PLACES; e++) begin
      if (entries[e].valid && !early_entry(entries[e])) begin
        early_shape = 1'b0;
      end
      for (int unsigned other = e + 1; other < PLACES; other++) begin
        if (entries[e].valid && entries[other].valid
            && entries[e].order_id == entries[other].order_id) begin
          early_shape = 1'b0;
        end
      end
    end
  end

`ifdef LEVEL_SUM_START
  a_early_shape :
  assert property (@(posedge clk) !rst_n || !table_done || early_shape);

`endif

`endif
`ifdef LEVEL_SUM_PRELOAD
  // Start after reset and the walk, with free bank entries of the early keys
  // The proof script simulates the reset and the walk and takes the state they leave as the
  // initial state, then frees the bank rows and the harness sums, so every assumption below
  // acts on the first cycle only.
  function automatic logic [ORD_ENTRIES-1:0] key_valid_bits();
    logic [ORD_ENTRIES-1:0] bits;
    for (int unsigned e = 0; e < ORD_ENTRIES; e++) begin
      bits[e] = entries[e].valid;
    end
    return bits;
  endfunction

  always_comb begin
    assume (rst_n);
  end

  always_comb begin
    if (preload_step) begin
      assume (early_shape);
      for (int unsigned e = 0; e < ORD_ENTRIES; e++) begin
        assume (entries[e].valid || entries[e] == '0);
      end
      assume (commit_qty_q == table_qty && commit_num_q == table_num);
      assume ((key_match != '0) == order_q.live && key_wrong == '0);
`ifdef LEVEL_SUM_JOIN
      for (int unsigned tick = 0; tick < WIN_TICKS; tick++) begin
        assume (level_q[tick] == table_level[tick]);
      end
      assume (!saturated_q);
`endif
    end
  end

  // Reach a start with every candidate slot of the early keys taken
  c_filled :
  cover property (@(posedge clk) preload_step && $countones(key_valid_bits()) == ORD_SLOTS);

`endif

  // Reach a forwarded event, a REPLACE_ADD and a full reduce of the watched order
  c_forward :
  cover property (@(posedge clk)
    rst_n && event_s5 && ord_bus.lvl_valid && u_ordtab.u_resolve.fwd_ahead_q);

  c_second :
  cover property (@(posedge clk) rst_n && second_s5 && ord_bus.lvl_valid);

  c_reduced :
  cover property (@(posedge clk)
    rst_n && event_s5 && ord_bus.lvl_valid && !ord_bus.lvl_add && ord_bus.lvl_cnt
    && pipe.s[5].evt.etype == EV_EXECUTE);

`ifdef LEVEL_SUM_ENGINE_COVERS
  // Reach a stash write, a kick by an ADD, and a kick and a move of the displacement engine
  c_stash_write :
  cover property (@(posedge clk) rst_n && u_ordtab.main_stash_we);

  c_kick :
  cover property (@(posedge clk) rst_n && u_ordtab.main_kick);

  c_engine_kick :
  cover property (@(posedge clk) rst_n && u_ordtab.eng_kick != '0);

  c_move :
  cover property (@(posedge clk) rst_n && u_ordtab.eng_we != '0 && u_ordtab.eng_kick == '0);

`endif
endmodule
