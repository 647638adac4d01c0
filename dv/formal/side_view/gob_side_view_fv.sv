// Held view proof harness

module gob_side_view_fv
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event input and the other units' walks
    input logic       beat_valid,
    input gob_event_t beat,
    input logic       others_done,

    // Book results at S3
    input logic [EPOCH_W-1:0] book_epoch,

    // Order results at S5
    input gob_exc_e                    ord_exc,
    input logic                        ord_hit,
    input gob_ord_loc_t                ord_loc,
    input logic                        ord_repl_ok,
    input logic                        ord_lvl_valid,
    input logic                        ord_side,
    input logic         [OFFSET_W-1:0] ord_offset,
    input logic                        ord_lvl_add,
    input logic         [   QTY_W-1:0] ord_lvl_qty,
    input logic                        ord_lvl_cnt
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned LEVEL_RANGE = 2 * WIN_TICKS;
  localparam int unsigned RANGE_W = $clog2(LEVEL_RANGE);
  localparam int unsigned COUNT_W = $clog2(LEVEL_RANGE + 1);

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
  gob_view_if view_bus ();
  gob_win_if win_bus ();
  gob_rc_if rc_bus ();

  logic                       first_q = 1'b1;
  logic                       tready_q;
  logic                       evt_valid_q;
  gob_event_t                 evt_q;
  logic                       others_q;
  logic                       side_done;
  logic                       all_done;

  gob_level_t                 level_q            [SIDES] [LEVEL_RANGE];
  logic                       op_s11;
  gob_level_t                 old_s11;
  gob_level_t                 new_s11;
  logic                       take_s11;
  logic       [LVL_ROW_W-1:0] refill_row;
  logic       [LVL_ROW_W-1:0] refill_q           [    2];
  logic       [  COUNT_W-1:0] occupied           [SIDES];
  logic       [  COUNT_W-1:0] needed             [SIDES];
  logic       [    SIDES-1:0] held_short;

  // Start in reset, held for two cycles, as the level update proof does
  logic       [          1:0] rst_hist_q = 2'b11;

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

  // Model the ingress handshake as gob_ingress gives it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q    <= 1'b0;
      evt_valid_q <= 1'b0;
      others_q    <= 1'b0;
    end else begin
      tready_q    <= all_done && evt_bus.accept_next;
      evt_valid_q <= beat_valid && tready_q;
      others_q    <= others_done;
    end
  end

  always_ff @(posedge clk) begin
    evt_q <= beat;
  end

  always_comb begin
    assume (!others_q || !rst_n || others_done);
  end

  assign all_done = side_done && others_done;
  assign evt_bus.valid = evt_valid_q;
  assign evt_bus.evt = evt_q;
  assign evt_bus.beat_accept = beat_valid && tready_q;
  assign evt_bus.replace_accept = beat_valid && tready_q && beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept = 1'b0;
  assign evt_bus.held_not_clear = beat_valid && !tready_q;
  assign evt_bus.steal = 1'b0;

  // Send no CLEAR or LIVE and keep the engines idle
  // Without engine slots no window moves and no far pull merges, so every view that the side
  // stage holds stays held until a later event of its side.
  always_comb begin
    assume (beat.etype != EV_CLEAR && beat.etype != EV_LIVE);
  end

  assign eng_bus.req = '0;
  assign eng_bus.cmd = '{default: '0};
  assign claim_bus.claim_req = '0;
  assign claim_bus.claim_book = '{default: '0};
  assign claim_bus.release_queue = '0;
  assign clear_bus.release_queue = '0;

  // Map every event to book 0, tracked, with the base at zero
  // One book keeps the level model small. Books share no side state, so other books would only
  // interleave slots.
  assign book_bus.tracked = 1'b1;
  assign book_bus.book = '0;
  assign book_bus.gap = 1'b0;
  assign book_bus.offset = '0;
  assign book_bus.price_ok = 1'b0;
  assign book_bus.base = '0;

  assign bookst_bus.epoch_s3 = book_epoch;
  assign bookst_bus.state_s12 = ST_LIVE;
  assign bookst_bus.state_changed_s12 = 1'b0;
  assign bookst_bus.quiet_s12 = 1'b0;
  assign bookst_bus.sweep_epoch = '0;
  assign bookst_bus.sweep_book = '0;

  // Drive the order results from free inputs, on the lowest two windows of offsets
  // Quantities below 16 are enough here, because the side stage acts on whether a level is
  // occupied and the value only passes through.
  assign ord_bus.exc = ord_exc;
  assign ord_bus.ord_hit = ord_hit;
  assign ord_bus.ord_loc = ord_loc;
  assign ord_bus.repl_ok = ord_repl_ok;
  assign ord_bus.lvl_valid = ord_lvl_valid;
  assign ord_bus.side = ord_side;
  assign ord_bus.offset = ord_offset;
  assign ord_bus.lvl_add = ord_lvl_add;
  assign ord_bus.lvl_qty = QTY_W'(ord_lvl_qty[3:0]);
  assign ord_bus.lvl_cnt = ord_lvl_cnt;

  always_comb begin
    assume (!ord_lvl_valid || ord_offset < OFFSET_W'(LEVEL_RANGE));
  end

`ifdef SIDE_VIEW_ABOVE
  localparam int unsigned OPENING = 16;
  localparam int unsigned OPENING_W = $clog2(OPENING + 1);
  localparam logic [OFFSET_W-1:0] OPENING_OFFSET[OPENING] = '{
      8,
      16,
      17,
      18,
      19,
      20,
      21,
      22,
      23,
      24,
      12,
      24,
      23,
      22,
      21,
      20
  };
  localparam logic [OPENING-1:0] OPENING_ADD = 16'b0000_0111_1111_1111;

  logic [OPENING_W-1:0] beats_q;
  logic [OPENING_W-1:0] slots_q;

  // Count the beats taken and the slots that reach S5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q <= '0;
      slots_q <= '0;
    end else begin
      if (evt_bus.beat_accept && beats_q != OPENING_W'(OPENING)) begin
        beats_q <= beats_q + 1'b1;
      end
      if (pipe.s[5].valid && slots_q != OPENING_W'(OPENING)) begin
        slots_q <= slots_q + 1'b1;
      end
    end
  end

  // Send only the five order events, and open with sixteen bid slots back to back that leave a
  // waiting cache of three far levels
  // The ADD at 8 places the bid window on offsets 0 to 15. Nine far levels above it (16 to 24)
  // fill the cache and push out 8 and then 16, and 12 is added behind the full cache, so the
  // two window levels lie in rows of their own. Five DELETEs of the best then leave 17 to 19
  // cached with 16 uncached, and every later slot is free.
  always_comb begin
    assume (beat.etype >= EV_ADD && beat.etype <= EV_REPLACE);
    if (beats_q != OPENING_W'(OPENING)) begin
      assume (beat_valid);
      assume (beat.etype == (OPENING_ADD[beats_q] ? EV_ADD : EV_DELETE));
    end
    if (pipe.s[5].valid && slots_q != OPENING_W'(OPENING)) begin
      assume (ord_exc == EXC_NONE);
      assume (ord_lvl_valid && ord_side == SIDE_BID && ord_lvl_cnt);
      assume (ord_offset == OPENING_OFFSET[slots_q]);
      assume (ord_lvl_add == OPENING_ADD[slots_q]);
      assume (ord_lvl_qty[3:0] == 4'd1);
    end
  end

  // Send every level operation to the bid side, with quantities of 0 or 1 and epochs at 0
  // Without CLEAR no epoch moves, and the quantities only pass through the side stage.
  always_comb begin
    assume (!ord_lvl_valid || ord_side == SIDE_BID);
    assume (ord_lvl_qty[3:1] == '0);
    assume (book_epoch == '0);
  end

  // Give each event the level operation that the order table gives it
  // An ADD and the second slot of a REPLACE add an order, a DELETE and the first slot of a
  // REPLACE remove one, and a CANCEL or EXECUTE reduces an order or removes it.
  always_comb begin
    if (pipe.s[5].valid && ord_lvl_valid) begin
      if (pipe.s[5].kind == SLOT_REPLACE_ADD || pipe.s[5].evt.etype == EV_ADD) begin
        assume (ord_lvl_add && ord_lvl_cnt);
      end else if (pipe.s[5].evt.etype == EV_DELETE || pipe.s[5].evt.etype == EV_REPLACE) begin
        assume (!ord_lvl_add && ord_lvl_cnt);
      end else begin
        assume (!ord_lvl_add);
      end
    end
  end

  // Keep offsets 0 to 15 in the window and make every higher offset a far level above it
  // An operation that the side stage places otherwise is refused at S11, where in_far is exact.
  always_comb begin
    assume (!op_s11 || win_bus.in_far == (pipe.s[11].offset >= OFFSET_W'(WIN_TICKS)));
  end
`else
  // Keep every level inside its side's window, so that any missing level is a window level
  // The side stage places the window with the first ADD of an empty side, and an operation that
  // it finds outside the window is refused here at S10 and S11, where it is known.
  always_comb begin
    assume (!(pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid && win_bus.pick_far));
    assume (!(op_s11 && win_bus.in_far));
  end
`endif

  // Level store model, one operation at a time in slot order
  // The level update proof shows that the pipelined store gives this result. Each operation is
  // assumed to be one that the order table can give: no reduce takes more than its level holds,
  // a count empties only with its quantity, and no level overflows.
  assign op_s11 = pipe.s[11].valid && pipe.s[11].tracked && pipe.s[11].lvl_valid;

  always_comb begin
    old_s11 = level_q[pipe.s[11].side][pipe.s[11].offset[RANGE_W-1:0]];
    new_s11 = old_s11;
    if (pipe.s[11].lvl_add) begin
      new_s11.qty   = old_s11.qty + pipe.s[11].lvl_qty;
      new_s11.count = old_s11.count + CNT_W'(pipe.s[11].lvl_cnt);
    end else begin
      new_s11.qty   = old_s11.qty - pipe.s[11].lvl_qty;
      new_s11.count = old_s11.count - CNT_W'(pipe.s[11].lvl_cnt);
    end
    if (new_s11.count == '0) begin
      new_s11 = '0;
    end
  end

  always_comb begin
    if (op_s11 && pipe.s[11].lvl_add) begin
      assume ({1'b0, old_s11.qty} + {1'b0, pipe.s[11].lvl_qty} <= {1'b0, {QTY_W{1'b1}}});
      assume (old_s11.count != '1);
      assume (pipe.s[11].lvl_qty != '0 || old_s11.count != '0 || !pipe.s[11].lvl_cnt);
      assume (pipe.s[11].lvl_cnt || old_s11.count != '0);
    end
    if (op_s11 && !pipe.s[11].lvl_add) begin
      assume (pipe.s[11].lvl_qty <= old_s11.qty && CNT_W'(pipe.s[11].lvl_cnt) <= old_s11.count);
      assume ((old_s11.count == CNT_W'(pipe.s[11].lvl_cnt)) == (old_s11.qty == pipe.s[11].lvl_qty));
    end
  end

  assign take_s11 = rst_n && op_s11 && pipe.s[11].book == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '{default: '{default: '0}};
    end else if (take_s11) begin
      level_q[pipe.s[11].side][pipe.s[11].offset[RANGE_W-1:0]] <= new_s11;
    end
  end

  assign level_bus.valid = op_s11 && side_done;
  assign level_bus.old_level = old_s11;
  assign level_bus.new_level = new_s11;
  assign level_bus.overflow = 1'b0;
  assign level_bus.far_full = 1'b0;

  // Serve refill rows from the model two cycles after the request
  // A ring position holds the level of whichever of its two offsets lies in the window, and the
  // other one is empty. A read sees the writes presented before it, as the level store does.
  always_comb begin
    for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
`ifdef SIDE_VIEW_ABOVE
      // Leave the upper offsets out, because they are far levels and live in the far store
      refill_row[lane*LEVEL_W+:LEVEL_W] =
          level_q[refill_bus.side][RANGE_W'(refill_bus.rrow) * LVL_PER_ROW + lane];
`else
      refill_row[lane*LEVEL_W+:LEVEL_W] =
          level_q[refill_bus.side][RANGE_W'(refill_bus.rrow) * LVL_PER_ROW + lane]
          | level_q[refill_bus.side][RANGE_W'(refill_bus.rrow) * LVL_PER_ROW + lane + WIN_TICKS];
`endif
    end
  end

  always_ff @(posedge clk) begin
    refill_q[0] <= refill_row;
    refill_q[1] <= refill_q[0];
  end

  assign refill_bus.gnt = refill_bus.req;
  assign refill_bus.data = refill_q[1];

  // Engines idle: no window write and no pull merge
  assign rc_bus.wr_win_bucket = '0;
  assign rc_bus.wr_bitmap = '0;
  assign rc_bus.merge_level = '0;
  assign rc_bus.merge_from = '0;
  assign rc_bus.merge_held = 1'b0;
  assign rc_bus.merge_locate = '0;
  assign rc_bus.merge_seq = '0;
  assign rc_bus.merge_timestamp = '0;

  // Units under proof
  gob_hazard u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(all_done),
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

  gob_side #(
      .TOPN_LEVELS(TOPN_PUB),
      .FAR_LEVELS (1'b1)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .level    (level_bus.reader),
      .refill   (refill_bus.topn),
      .bookst   (bookst_bus.reader),
      .view     (view_bus.topn),
      .win      (win_bus.side),
      .rc       (rc_bus.side),
      .stat     (stat_bus.side),
      .init_done(side_done)
  );

  // Count the levels of each side and the depth that a full view shows
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      occupied[side] = '0;
      for (int unsigned tick = 0; tick < LEVEL_RANGE; tick++) begin
        occupied[side] = occupied[side] + COUNT_W'(level_q[side][tick].count != '0);
      end
      needed[side] = (occupied[side] > COUNT_W'(TOPN_PUB)) ? COUNT_W'(TOPN_PUB) : occupied[side];
    end
  end

  // Find the held views that leave out a level
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      held_short[side] = u_side.u_topn.hold_mask[side]
                      && COUNT_W'(u_side.u_topn.post_s12[side].used) < needed[side];
    end
  end

`ifdef SIDE_VIEW_FULL
  logic             slot_s12;
  logic [SIDES-1:0] view_short;

  logic [SIDES-1:0] excused;

`ifdef SIDE_VIEW_ABOVE
  logic [COUNT_W-1:0] far_count[SIDES];

  // Excuse the views whose first missing level is far, held or not
  // Every far level of this harness lies ahead of every window level, so a view with fewer levels
  // than the side has far levels misses a far level first. A held view that misses a window level
  // first is not excused.
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      far_count[side] = '0;
      for (int unsigned tick = WIN_TICKS; tick < LEVEL_RANGE; tick++) begin
        far_count[side] = far_count[side] + COUNT_W'(level_q[side][tick].count != '0);
      end
      excused[side] = COUNT_W'(u_side.u_topn.post_s12[side].used) < far_count[side];
    end
  end
`else
  // Excuse the held views, which wait for a far level
  assign excused = u_side.u_topn.hold_mask;
`endif

  // Find the slot views and published views that leave out a level
  assign slot_s12 = u_side.u_topn.op_s12 || u_side.u_topn.merge_s12;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      view_short[side] = COUNT_W'(u_side.u_topn.post_s12[side].used) < needed[side]
                      && ((slot_s12 && u_side.u_topn.side_s12 == 1'(side) && !excused[side])
                          || (view_bus.valid && view_bus.side_mask[side]));
    end
  end

  // Show every level of a side up to the view depth unless the view is excused
  a_view_full :
  assert property (@(posedge clk) !rst_n || !side_done || view_short == '0);
`elsif SIDE_VIEW_ABOVE
  // Check no held view here, because the held views of this opening wait for far levels
`else
  // Hold a view only for a far level, which this harness never has
  a_held_far :
  assert property (@(posedge clk) !rst_n || !side_done || held_short == '0);
`endif

  // Reach a held view, a short cache and a view of five levels
  c_held :
  cover property (@(posedge clk) rst_n && u_side.u_topn.hold_mask != '0);

`ifndef SIDE_VIEW_ABOVE
  c_five :
  cover property (@(posedge clk) rst_n && view_bus.valid && u_side.u_topn.post_s12[0].used == USED_W'(TOPN_PUB));
`else
  localparam int unsigned AHEAD = 5;

  logic               bid_s12;
  logic               waiting_s12;
  logic [COUNT_W-1:0] window_levels;
  logic [RANGE_W-1:0] best_s11;
  logic               best_gone_q;
  logic [  AHEAD-1:0] ahead_q;
  logic               waited_q;
  logic               released_q;
  logic [        1:0] removals_q;

  // Count the window levels of the bid side and find its best level
  always_comb begin
    window_levels = '0;
    best_s11 = '0;
    for (int unsigned tick = 0; tick < LEVEL_RANGE; tick++) begin
      if (level_q[SIDE_BID][tick].count != '0) begin
        best_s11 = RANGE_W'(tick);
        if (tick < WIN_TICKS) begin
          window_levels = window_levels + 1'b1;
        end
      end
    end
  end

  // Find a bid slot at S12 whose filled cache waits behind uncached far levels above the window
  assign bid_s12 = pipe.s[12].valid && pipe.s[12].tracked && pipe.s[12].lvl_valid
                && pipe.s[12].side == SIDE_BID;
  assign waiting_s12 = (u_side.u_topn.row_filled_s12.cache.used == '0
                        || u_side.u_topn.tail_pos_filled_s12.above)
                    && u_side.u_topn.row_filled_s12.far_above
                       > TOTAL_W'(u_side.u_topn.row_filled_s12.cache.used);

  // Follow the wait, its release and the removals of the best behind it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_gone_q <= 1'b0;
      ahead_q     <= '0;
      waited_q    <= 1'b0;
      released_q  <= 1'b0;
      removals_q  <= '0;
    end else begin
      best_gone_q <= take_s11 && !pipe.s[11].lvl_add && new_s11.count == '0
                  && pipe.s[11].side == SIDE_BID && pipe.s[11].offset[RANGE_W-1:0] == best_s11;
      ahead_q <= {ahead_q[AHEAD-2:0], bid_s12};
      if (bid_s12 && waiting_s12 && window_levels >= COUNT_W'(2)) begin
        waited_q <= 1'b1;
      end
      if (bid_s12 && waited_q && !pipe.s[12].lvl_add && !waiting_s12) begin
        released_q <= 1'b1;
      end
      if (bid_s12 && released_q && best_gone_q && removals_q != '1) begin
        removals_q <= removals_q + 1'b1;
      end
    end
  end

  // Reach the wait, the release with window levels behind, alone and with slots ahead, and two
  // removals of the best after it
  c_wait :
  cover property (@(posedge clk) rst_n && bid_s12 && waiting_s12 && window_levels >= COUNT_W'(2));

  c_release :
  cover property (@(posedge clk) rst_n && bid_s12 && waited_q && !pipe.s[12].lvl_add
                  && !waiting_s12 && window_levels >= COUNT_W'(2));

  c_release_alone :
  cover property (@(posedge clk) rst_n && bid_s12 && waited_q && !pipe.s[12].lvl_add
                  && !waiting_s12 && window_levels >= COUNT_W'(2) && ahead_q == '0);

  c_best_twice :
  cover property (@(posedge clk) rst_n && removals_q == 2'd2);
`endif

endmodule
