// Issue stage and slot pipeline

module gob_hazard
  import gob_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
          gob_evt_if.hazard    evt,
          gob_pipe_if.hazard   pipe,
          gob_book_if.reader   book,
          gob_bookst_if.reader bookst,
          gob_ord_if.reader    ord,
          gob_level_if.reader  level,
          gob_stat_if.hazard   stat
);

  // Issue sources, highest priority first
  localparam int SRC_REPLACE_ADD = 0;
  localparam int SRC_EVENT = 1;
  localparam int SOURCES = 2;

  localparam int ORD_FWD = 4;
  localparam int LVL_FWD = 3;
  localparam int SIDE_FWD = 3;

  logic      [ SOURCES-1:0] source_req;
  gob_slot_t                source_slot     [ SOURCES];
  gob_slot_t                issue_slot;

  gob_slot_t                stage_q         [2:STAGES];
  gob_slot_t                stage_d         [2:STAGES];
  gob_slot_t                book_resolved;

  logic      [ ORD_FWD-1:0] ord_match;
  logic      [ LVL_FWD-1:0] lvl_match;
  logic      [ LVL_FWD-1:0] lvl_newest;
  logic      [SIDE_FWD-1:0] side_match;
  logic      [ ORD_FWD-1:0] ord_fwd_q;
  logic      [ LVL_FWD-1:0] lvl_fwd_q;
  logic      [SIDE_FWD-1:0] side_older_q;

  logic                     stall_replace_q;

  // Build the second slot of a REPLACE from the REPLACE in s[2]
  always_comb begin
    source_slot[SRC_REPLACE_ADD] = '0;
    source_slot[SRC_REPLACE_ADD].valid = 1'b1;
    source_slot[SRC_REPLACE_ADD].kind = SLOT_REPLACE_ADD;
    source_slot[SRC_REPLACE_ADD].replay = stage_q[2].replay;
    source_slot[SRC_REPLACE_ADD].park_queue = stage_q[2].park_queue;
    source_slot[SRC_REPLACE_ADD].evt = stage_q[2].evt;
    source_req[SRC_REPLACE_ADD]             = stage_q[2].valid
                                           && stage_q[2].kind == SLOT_EVENT
                                           && stage_q[2].evt.etype == EV_REPLACE;
  end

  // Build the input event slot
  always_comb begin
    source_slot[SRC_EVENT]       = '0;
    source_slot[SRC_EVENT].valid = 1'b1;
    source_slot[SRC_EVENT].kind  = SLOT_EVENT;
    source_slot[SRC_EVENT].evt   = evt.evt;
    source_req[SRC_EVENT]        = evt.valid;
  end

  // Pick the first source that asks, else an idle slot
  always_comb begin
    issue_slot = '0;
    for (int src = SOURCES - 1; src >= 0; src--) begin
      if (source_req[src]) begin
        issue_slot = source_slot[src];
      end
    end
  end

  // Plan the slot two cycles ahead
  // The cycle after a REPLACE handshake issues its REPLACE_ADD, so no beat may be taken for it.
  assign evt.accept_next = init_done && !evt.replace_accept;

  // Resolve the book group in S3
  // A REPLACE_ADD follows its REPLACE by one stage and copies its book, so the directory result
  // on the book interface is not used for it.
  always_comb begin
    book_resolved        = stage_q[3];
    book_resolved.parked = 1'b0;
    if (stage_q[3].kind == SLOT_REPLACE_ADD) begin
      book_resolved.tracked = stage_q[4].tracked;
      book_resolved.book    = stage_q[4].book;
      book_resolved.epoch   = stage_q[4].epoch;
      book_resolved.gap     = 1'b0;
    end else begin
      book_resolved.tracked = book.tracked;
      book_resolved.book    = book.book;
      book_resolved.epoch   = bookst.epoch_s3;
      book_resolved.gap     = book.gap;
    end
  end

  // Advance every stage, capturing results at S3, S5 and S11
  always_comb begin
    stage_d[2] = issue_slot;
    for (int unsigned k = 3; k <= STAGES; k++) begin
      stage_d[k] = stage_q[k-1];
    end

    stage_d[4]               = book_resolved;

    stage_d[6].exc           = ord.exc;
    stage_d[6].ord_hit       = ord.ord_hit;
    stage_d[6].ord_loc       = ord.ord_loc;
    stage_d[6].repl_ok       = ord.repl_ok;
    stage_d[6].lvl_valid     = ord.lvl_valid;
    stage_d[6].side          = ord.side;
    stage_d[6].offset        = ord.offset;
    stage_d[6].lvl_add       = ord.lvl_add;
    stage_d[6].lvl_qty       = ord.lvl_qty;
    stage_d[6].lvl_cnt       = ord.lvl_cnt;

    stage_d[12].lvl_overflow = level.valid && level.overflow;
  end

  // Register the slots, resetting only their valid bits
  always_ff @(posedge clk) begin
    for (int unsigned k = 2; k <= STAGES; k++) begin
      stage_q[k] <= stage_d[k];
      if (!rst_n) begin
        stage_q[k].valid <= 1'b0;
      end
    end
  end

  // Drive the pipeline
  assign pipe.s[1] = issue_slot;
  for (genvar k = 2; k <= STAGES; k++) begin : g_stage
    assign pipe.s[k] = stage_q[k];
  end

  // Match the order keys one stage early
  // The select for s[4] against s[5..8] is compared while the slot is still in s[3], so the
  // 64-bit order ID compare stays out of S4, where the select drives the order-table data mux.
  always_comb begin
    for (int k = 0; k < ORD_FWD; k++) begin
      ord_match[k] = book_resolved.valid && book_resolved.tracked
                  && stage_q[4+k].valid && stage_q[4+k].tracked
                  && stage_q[4+k].kind == SLOT_EVENT
                  && stage_q[4+k].book == book_resolved.book
                  && stage_q[4+k].evt.order_id == stage_q[3].evt.order_id;
    end
  end

  // Match the level keys one stage early
  always_comb begin
    for (int k = 0; k < LVL_FWD; k++) begin
      lvl_match[k] = stage_q[9].valid && stage_q[9].tracked
                  && stage_q[10+k].valid && stage_q[10+k].tracked
                  && stage_q[10+k].lvl_valid
                  && stage_q[10+k].book == stage_q[9].book
                  && stage_q[10+k].side == stage_q[9].side
                  && stage_q[10+k].offset == stage_q[9].offset;
    end
  end

  // Keep only the newest level match
  always_comb begin
    lvl_newest = '0;
    for (int k = LVL_FWD - 1; k >= 0; k--) begin
      if (lvl_match[k]) begin
        lvl_newest = '0;
        lvl_newest[k] = 1'b1;
      end
    end
  end

  // Match the book side keys one stage early
  always_comb begin
    for (int k = 0; k < SIDE_FWD; k++) begin
      side_match[k] = stage_q[6].valid && stage_q[6].tracked
                   && stage_q[7+k].valid && stage_q[7+k].tracked
                   && stage_q[7+k].lvl_valid
                   && stage_q[7+k].book == stage_q[6].book
                   && stage_q[7+k].side == stage_q[6].side;
    end
  end

  // Register the selects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ord_fwd_q    <= '0;
      lvl_fwd_q    <= '0;
      side_older_q <= '0;
    end else begin
      ord_fwd_q    <= ord_match;
      lvl_fwd_q    <= lvl_newest;
      side_older_q <= side_match;
    end
  end

  assign pipe.ord_fwd_sel = ord_fwd_q;
  assign pipe.lvl_fwd_sel = lvl_fwd_q;
  assign pipe.side_older  = side_older_q;

  // Count the cycle of low tready after each REPLACE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_replace_q <= 1'b0;
    end else begin
      stall_replace_q <= init_done && evt.replace_accept;
    end
  end

  assign stat.stall_replace   = stall_replace_q;

  // No engine, replay or park sources are issued yet
  assign stat.stall_engine    = 1'b0;
  assign stat.stall_replay    = 1'b0;
  assign stat.stall_park_full = 1'b0;
  assign stat.stall_clear_wait = 1'b0;

endmodule
