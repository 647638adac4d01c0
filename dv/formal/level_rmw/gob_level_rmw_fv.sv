// Level update proof harness

module gob_level_rmw_fv
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event input and the other units' walks
    input logic       beat_valid,
    input gob_event_t beat,
    input logic       others_done,

    // Book results at S3
    input logic               book_tracked,
    input logic [ BOOK_W-1:0] book_book,
    input logic               book_gap,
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
    input logic                        ord_lvl_cnt,

    // Refill reads on the second port
    input logic                  refill_req,
    input logic                  refill_side,
    input logic [    BOOK_W-1:0] refill_book,
    input logic [LVL_RROW_W-1:0] refill_rrow,

    // Level under watch, held for the whole trace
    input logic [BOOK_W-1:0] watch_book,
    input logic              watch_side,
    input logic [RING_W-1:0] watch_offset
);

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

  logic                        first_q = 1'b1;
  logic                        tready_q;
  logic                        evt_valid_q;
  gob_event_t                  evt_q;
  logic                        others_q;
  logic                        level_done;
  logic                        all_done;

  logic       [    BOOK_W-1:0] watch_book_q;
  logic                        watch_side_q;
  logic       [    RING_W-1:0] watch_offset_q;
  logic       [LVL_ADDR_W-1:0] watch_row;
  logic       [LVL_SLOT_W-1:0] watch_lane;
  logic       [ LVL_ROW_W-1:0] stored_row;
  gob_level_t                  stored;

  logic                        op_s10;
  logic                        op_s11;
  logic                        watched_s10;
  logic                        watched_s11;
  logic       [      STAGES:6] watched;
  logic                        pipe_empty;
  gob_level_t                  read_s9;
  logic       [ LVL_ROW_W-1:0] read_row_s9;

  typedef struct packed {
    logic             op;
    logic             add;
    logic [QTY_W-1:0] qty;
    logic             cnt;
  } stream_t;

  localparam int unsigned STREAM_DELAY = 5;

  stream_t          stream_s5;
  stream_t          stream_q           [1:STREAM_DELAY];

  gob_level_t       spec_new;
  logic             spec_overflow;
  gob_level_t       shadow_q;
  gob_level_t       prior_q;
  logic             overflow_q;
  gob_level_t       committed_q;

  // Start in reset, held for two cycles
  // A one-cycle reset lets the level store write a stale result word into row 0 at the start of
  // the walk, so the proof assumes the two-cycle reset that the testbench always gives.
  logic       [1:0] rst_hist_q = 2'b11;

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

  // Hold the watched level
  always_ff @(posedge clk) begin
    watch_book_q   <= watch_book;
    watch_side_q   <= watch_side;
    watch_offset_q <= watch_offset;
  end

  always_comb begin
    assume (watch_book == watch_book_q && watch_side == watch_side_q
            && watch_offset == watch_offset_q);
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

  assign all_done = level_done && others_done;
  assign evt_bus.valid = evt_valid_q;
  assign evt_bus.evt = evt_q;
  assign evt_bus.beat_accept = beat_valid && tready_q;
  assign evt_bus.replace_accept = beat_valid && tready_q && beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept = 1'b0;
  assign evt_bus.held_not_clear = beat_valid && !tready_q;
  assign evt_bus.steal = 1'b0;

  // Send no CLEAR and keep the engines idle, so no park queue is bound
  // The level path treats every event type alike apart from REPLACE, so leaving CLEAR out loses
  // no slot sequence. The park order proof covers the queues.
  always_comb begin
    assume (beat.etype != EV_CLEAR);
  end

  assign eng_bus.req = '0;
  assign eng_bus.cmd = '{default: '0};
  assign claim_bus.claim_req = '0;
  assign claim_bus.claim_book = '{default: '0};
  assign claim_bus.release_queue = '0;
  assign clear_bus.release_queue = '0;

  // Drive the book and order results from free inputs
  assign book_bus.tracked = book_tracked;
  assign book_bus.book = book_book;
  assign book_bus.gap = book_gap;
  assign book_bus.offset = '0;
  assign book_bus.price_ok = 1'b0;
  assign book_bus.base = '0;

  assign bookst_bus.epoch_s3 = book_epoch;
  assign bookst_bus.state_s12 = ST_LIVE;
  assign bookst_bus.state_changed_s12 = 1'b0;
  assign bookst_bus.sweep_epoch = '0;
  assign bookst_bus.sweep_book = '0;

  assign ord_bus.exc = ord_exc;
  assign ord_bus.ord_hit = ord_hit;
  assign ord_bus.ord_loc = ord_loc;
  assign ord_bus.repl_ok = ord_repl_ok;
  assign ord_bus.lvl_valid = ord_lvl_valid;
  assign ord_bus.side = ord_side;
  assign ord_bus.offset = ord_offset;
  assign ord_bus.lvl_add = ord_lvl_add;
  assign ord_bus.lvl_qty = ord_lvl_qty;
  assign ord_bus.lvl_cnt = ord_lvl_cnt;

`ifdef GOB_FV_COVER
  // Put every operation on one level for the covers
  // The covers then search far fewer traces, and any trace they find is also a trace of the
  // proof's environment.
  always_comb begin
    assume (watch_book == '0 && !watch_side && watch_offset == '0);
    assume (book_book == '0 && !ord_side && ord_offset == '0);
  end

`endif
  // Keep every level operation inside the window
  always_comb begin
    assume (!ord_lvl_valid || ord_offset < OFFSET_W'(WIN_TICKS));
  end

  assign refill_bus.req  = refill_req;
  assign refill_bus.side = refill_side;
  assign refill_bus.book = refill_book;
  assign refill_bus.rrow = refill_rrow;

  always_comb begin
    assume (!refill_req || level_done);
  end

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

  // Window-only build: every level in the level store
  gob_win_if win_bus ();
  gob_far_if far_bus ();
  gob_lvleng_if lvleng_bus ();

  assign win_bus.rd_level = 1'b1;
  assign win_bus.rd_far   = 1'b0;
  assign win_bus.pick_far = 1'b0;
  assign win_bus.in_far   = 1'b0;
  assign far_bus.hit      = 1'b0;
  assign far_bus.value    = '0;
  assign far_bus.full     = 1'b0;
  assign lvleng_bus.wdata = '0;

  gob_level #(
      .FAR_LEVELS(1'b0)
  ) u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .level    (level_bus.level),
      .refill   (refill_bus.level),
      .win      (win_bus.reader),
      .far      (far_bus.level),
      .lvleng   (lvleng_bus.level),
      .init_done(level_done)
  );

  // Find the watched level in the store
  assign watch_row = {watch_offset_q[RING_W-1:LVL_SLOT_W], watch_book_q};
  assign watch_lane = watch_offset_q[LVL_SLOT_W-1:0];
  assign stored_row = watch_side_q ? u_level.g_store[1].u_ram.g_flops.mem[watch_row]
                                   : u_level.g_store[0].u_ram.g_flops.mem[watch_row];

  always_comb begin
    stored = '0;
    for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
      if (watch_lane == LVL_SLOT_W'(lane)) begin
        stored = stored_row[lane*LEVEL_W+:LEVEL_W];
      end
    end
  end

  // Classify the slots at S10 and S11
  assign op_s10 = pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid;
  assign op_s11 = pipe.s[11].valid && pipe.s[11].tracked && pipe.s[11].lvl_valid;

  always_comb begin
    for (int unsigned k = 6; k <= STAGES; k++) begin
      watched[k] = pipe.s[k].valid && pipe.s[k].tracked && pipe.s[k].lvl_valid
                && pipe.s[k].book == watch_book_q && pipe.s[k].side == watch_side_q
                && pipe.s[k].offset == OFFSET_W'(watch_offset_q);
    end
  end

  assign watched_s10 = watched[10];
  assign watched_s11 = watched[11];

  always_comb begin
    pipe_empty = !tready_q && !evt_valid_q;
    for (int unsigned k = 2; k <= STAGES; k++) begin
      if (pipe.s[k].valid) begin
        pipe_empty = 1'b0;
      end
    end
  end

  // Delay the watched level's operations as the order results give them at S5
  // The one-at-a-time model of the level sum proof takes the operations there, so this ties the
  // two proofs to one stream.
  always_comb begin
    stream_s5 = '0;
    stream_s5.op  = pipe.s[5].valid && pipe.s[5].tracked && ord_lvl_valid
                 && pipe.s[5].book == watch_book_q && ord_side == watch_side_q
                 && ord_offset == OFFSET_W'(watch_offset_q);
    if (stream_s5.op) begin
      stream_s5.add = ord_lvl_add;
      stream_s5.qty = ord_lvl_qty;
      stream_s5.cnt = ord_lvl_cnt;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= '{default: '0};
    end else begin
      stream_q[1] <= stream_s5;
      for (int unsigned k = 2; k <= STREAM_DELAY; k++) begin
        stream_q[k] <= stream_q[k-1];
      end
    end
  end

  // Apply one operation at a time to the watched level
  always_comb begin
    logic [QTY_W:0] qty_wide;
    logic [CNT_W:0] count_wide;
    spec_overflow = 1'b0;
    if (pipe.s[10].lvl_add) begin
      qty_wide = (QTY_W + 1)'(shadow_q.qty) + (QTY_W + 1)'(pipe.s[10].lvl_qty);
      count_wide = (CNT_W + 1)'(shadow_q.count) + (CNT_W + 1)'(pipe.s[10].lvl_cnt);
      spec_overflow = qty_wide > (QTY_W + 1)'({QTY_W{1'b1}})
                   || count_wide > (CNT_W + 1)'({CNT_W{1'b1}});
      spec_new.qty = (qty_wide > (QTY_W + 1)'({QTY_W{1'b1}})) ? {QTY_W{1'b1}} : qty_wide[QTY_W-1:0];
      spec_new.count = (count_wide > (CNT_W + 1)'({CNT_W{1'b1}})) ? {CNT_W{1'b1}}
                                                                  : count_wide[CNT_W-1:0];
    end else begin
      spec_new.qty = (shadow_q.qty > pipe.s[10].lvl_qty) ? shadow_q.qty - pipe.s[10].lvl_qty : '0;
      spec_new.count = (shadow_q.count > CNT_W'(pipe.s[10].lvl_cnt))
                     ? shadow_q.count - CNT_W'(pipe.s[10].lvl_cnt) : '0;
    end
    if (spec_new.count == '0) begin
      spec_new = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q    <= '0;
      prior_q     <= '0;
      overflow_q  <= 1'b0;
      committed_q <= '0;
    end else begin
      if (watched_s10) begin
        shadow_q   <= spec_new;
        prior_q    <= shadow_q;
        overflow_q <= spec_overflow;
      end
      if (watched_s11) begin
        committed_q <= shadow_q;
      end
    end
  end

`ifdef GOB_FV_STREAM
  // Take the operations at S10 exactly as S5 gave them
  a_stream :
  assert property (@(posedge clk)
    !rst_n || (watched_s10 == stream_q[STREAM_DELAY].op
               && (!watched_s10 || (pipe.s[10].lvl_add == stream_q[STREAM_DELAY].add
                                    && pipe.s[10].lvl_qty == stream_q[STREAM_DELAY].qty
                                    && pipe.s[10].lvl_cnt == stream_q[STREAM_DELAY].cnt))));

  // Strengthen the induction with the same match at S6 to S9
  for (genvar k = 1; k < STREAM_DELAY; k++) begin : g_stream_inv
    a_stream_stage :
    assert property (@(posedge clk)
      !rst_n || (watched[5+k] == stream_q[k].op
                 && (!watched[5+k] || (pipe.s[5+k].lvl_add == stream_q[k].add
                                       && pipe.s[5+k].lvl_qty == stream_q[k].qty
                                       && pipe.s[5+k].lvl_cnt == stream_q[k].cnt))));
  end

`else
  // Report a level operation exactly for each operation slot
  a_valid :
  assert property (@(posedge clk) !rst_n || !level_done || level_bus.valid == op_s11);

  // Match the one-at-a-time result
  a_new_level :
  assert property (@(posedge clk) !rst_n || !watched_s11 || level_bus.new_level == shadow_q);

  a_old_level :
  assert property (@(posedge clk) !rst_n || !watched_s11 || level_bus.old_level == prior_q);

  a_overflow :
  assert property (@(posedge clk) !rst_n || !watched_s11 || level_bus.overflow == overflow_q);

  // Keep the stored word equal to the committed value
  a_stored :
  assert property (@(posedge clk) !rst_n || !level_done || stored == committed_q);

  a_settled :
  assert property (@(posedge clk) !rst_n || !level_done || watched_s11 || shadow_q == committed_q);

  a_prior :
  assert property (@(posedge clk) !rst_n || !watched_s11 || prior_q == committed_q);

  // Zero the store and keep the pipe empty during the walk
  a_walk_zero :
  assert property (@(posedge clk)
    !rst_n || level_done || u_level.walk_row <= watch_row || stored == '0);

  a_walk_idle :
  assert property (@(posedge clk)
    !rst_n || level_done || (pipe_empty && shadow_q == '0 && committed_q == '0));

  // Strengthen the induction with the state of the read-modify-write in flight
  // Each of these holds one cycle after any reset. As assertions they let the induction close
  // at a depth of a few cycles instead of the whole pipeline.
  always_comb begin
    read_row_s9 = watch_side_q ? u_level.g_store[1].u_ram.g_flops.rd_stage
                               : u_level.g_store[0].u_ram.g_flops.rd_stage;
    read_s9 = '0;
    for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
      if (watch_lane == LVL_SLOT_W'(lane)) begin
        read_s9 = read_row_s9[lane*LEVEL_W+:LEVEL_W];
      end
    end
  end

  for (genvar k = 2; k <= STAGES; k++) begin : g_slot_inv
    a_no_engine :
    assert property (@(posedge clk) !rst_n || !(pipe.s[k].valid && pipe.s[k].kind == SLOT_ENGINE));

    if (k >= 6) begin : g_window
      a_in_window :
      assert property (@(posedge clk)
        !rst_n || !(pipe.s[k].valid && pipe.s[k].lvl_valid)
        || pipe.s[k].offset < OFFSET_W'(WIN_TICKS));
    end
  end

  a_park_idle :
  assert property (@(posedge clk)
    !rst_n || (&u_hazard.u_park.free && !u_hazard.u_issue.hold_q && !u_hazard.u_issue.wait_new_q
               && u_hazard.u_park.fetched_q == '0 && u_hazard.u_park.fetch_valid_q == '0));

  a_write_op :
  assert property (@(posedge clk) !rst_n || u_level.write_op_q == op_s11);

  a_operand :
  assert property (@(posedge clk)
    !rst_n || !op_s10 || (u_level.rmw_add == pipe.s[10].lvl_add
                          && u_level.rmw_cnt == pipe.s[10].lvl_cnt
                          && u_level.rmw_operand == (pipe.s[10].lvl_add ? pipe.s[10].lvl_qty
                                                                        : ~pipe.s[10].lvl_qty)));

  a_select :
  assert property (@(posedge clk)
    !rst_n || !watched[10]
    || pipe.lvl_fwd_sel == {watched[13] && !watched[12] && !watched[11],
                            watched[12] && !watched[11], watched[11]});

  a_read_s9 :
  assert property (@(posedge clk)
    !rst_n || !watched[9] || watched[11] || watched[12] || read_s9 == shadow_q);

  a_read_s10 :
  assert property (@(posedge clk)
    !rst_n || !watched[10] || watched[11] || watched[12] || watched[13]
    || u_level.rmw_ram_level == shadow_q);

  a_written_s12 :
  assert property (@(posedge clk)
    !rst_n || !watched[12] || watched[11] || u_level.written_s12_q == shadow_q);

  a_written_s13 :
  assert property (@(posedge clk)
    !rst_n || !watched[13] || watched[12] || watched[11] || u_level.written_s13_q == shadow_q);

  a_old_s10 :
  assert property (@(posedge clk) !rst_n || !watched[10] || u_level.rmw_old == shadow_q);

  // Reach every forwarding distance, an overflow and a REPLACE_ADD
  c_forward_s11 :
  cover property (@(posedge clk) rst_n && watched_s10 && pipe.lvl_fwd_sel[0]);

  c_forward_s12 :
  cover property (@(posedge clk) rst_n && watched_s10 && pipe.lvl_fwd_sel[1]);

  c_forward_s13 :
  cover property (@(posedge clk) rst_n && watched_s10 && pipe.lvl_fwd_sel[2]);

  c_overflow :
  cover property (@(posedge clk) rst_n && watched_s11 && level_bus.overflow);

  c_replace_add :
  cover property (@(posedge clk) rst_n && watched_s11 && pipe.s[11].kind == SLOT_REPLACE_ADD);

`endif

endmodule
