// Issue stage and slot pipeline

module gob_hazard
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
          gob_evt_if.hazard    evt,
          gob_eng_if.hazard    eng,
          gob_claim_if.hazard  claim,
          gob_clear_if.hazard  clear,
          gob_pipe_if.hazard   pipe,
          gob_book_if.reader   book,
          gob_bookst_if.reader bookst,
          gob_ord_if.reader    ord,
          gob_level_if.reader  level,
          gob_stat_if.hazard   stat
);

  localparam int ORD_FWD = 4;
  localparam int LVL_FWD = 3;
  localparam int SIDE_FWD = 3;

  gob_slot_t                 issue_slot;
  gob_slot_t                 stage_q           [2:STAGES];
  gob_slot_t                 stage_d           [2:STAGES];
  gob_slot_t                 book_resolved;

  logic       [ ORD_FWD-1:0] ord_match;
  logic       [ LVL_FWD-1:0] lvl_match;
  logic       [ LVL_FWD-1:0] lvl_newest;
  logic       [SIDE_FWD-1:0] side_match;
  logic       [ ORD_FWD-1:0] ord_fwd_q;
  logic       [ LVL_FWD-1:0] lvl_fwd_q;
  logic       [SIDE_FWD-1:0] side_older_q;

  // Park queue links
  logic                      older_replace;
  logic       [PARK_Q_W-1:0] clear_queue;
  logic                      clear_free_any;
  logic       [PARK_Q_W-1:0] clear_free_queue;
  logic                      clear_hold_go;
  logic                      clear_held;
  logic                      park_room;
  logic                      s3_event;
  logic                      s3_park;
  logic       [    STAGES:4] later_tracked;
  logic       [  BOOK_W-1:0] later_book        [4:STAGES];
  logic       [         2:0] pending_events;
  logic                      replay_pop;
  logic       [         2:0] replay_count;
  gob_event_t                replay_evt;
  logic       [PARK_Q_W-1:0] replay_queue;
  logic       [  BOOK_W-1:0] replay_book;
  logic       [         1:0] replay_is_replace;

  // Follow a REPLACE in s[2] with its second slot
  assign older_replace = stage_q[2].valid && stage_q[2].kind == SLOT_EVENT
                      && stage_q[2].evt.etype == EV_REPLACE;

  // Issue one slot a cycle
  gob_hazard_issue #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .evt              (evt),
      .eng              (eng),
      .older_replace    (older_replace),
      .older_replay     (stage_q[2].replay),
      .older_queue      (stage_q[2].park_queue),
      .older_evt        (stage_q[2].evt),
      .clear_queue      (clear_queue),
      .clear_free_any   (clear_free_any),
      .clear_free_queue (clear_free_queue),
      .park_room        (park_room),
      .clear_hold_go    (clear_hold_go),
      .clear_held       (clear_held),
      .replay_count     (replay_count),
      .replay_evt       (replay_evt),
      .replay_queue     (replay_queue),
      .replay_book      (replay_book),
      .replay_is_replace(replay_is_replace),
      .replay_pop       (replay_pop),
      .issue_slot       (issue_slot),
      .stall_replace    (stat.stall_replace),
      .stall_engine     (stat.stall_engine),
      .stall_replay     (stat.stall_replay),
      .stall_park_full  (stat.stall_park_full),
      .stall_clear_wait (stat.stall_clear_wait)
  );

  // Count the new events that may still reach S3, a waiting CLEAR included
  always_comb begin
    pending_events = 3'(evt.valid) + 3'(evt.beat_accept) + 3'(clear_held);
    for (int unsigned k = 2; k <= 3; k++) begin
      if (stage_q[k].valid && stage_q[k].kind == SLOT_EVENT && !stage_q[k].replay) begin
        pending_events = pending_events + 1'b1;
      end
    end
  end

  // Collect the books of the tracked slots past S3
  always_comb begin
    for (int unsigned k = 4; k <= STAGES; k++) begin
      later_tracked[k] = stage_q[k].valid && stage_q[k].tracked;
      later_book[k]    = stage_q[k].book;
    end
  end

  assign s3_event = stage_q[3].valid && stage_q[3].kind == SLOT_EVENT;

  // Park and replay
  gob_hazard_park #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_accept     (evt.clear_accept),
      .clear_hold_go    (clear_hold_go),
      .clear_queue      (clear_queue),
      .clear_free_any   (clear_free_any),
      .clear_free_queue (clear_free_queue),
      .s3_event         (s3_event),
      .s3_replay        (stage_q[3].replay),
      .s3_queue         (stage_q[3].park_queue),
      .s3_evt           (stage_q[3].evt),
      .s3_tracked       (book.tracked),
      .s3_book          (book.book),
      .s3_park          (s3_park),
      .later_tracked    (later_tracked),
      .later_book       (later_book),
      .pending_events   (pending_events),
      .park_room        (park_room),
      .replay_pop       (replay_pop),
      .replay_count     (replay_count),
      .replay_evt       (replay_evt),
      .replay_queue     (replay_queue),
      .replay_book      (replay_book),
      .replay_is_replace(replay_is_replace),
      .claim            (claim),
      .clear            (clear)
  );

  // Resolve the book group in S3
  // A REPLACE_ADD follows its REPLACE by one stage and copies its book and park decision, so
  // the directory result on the book interface is not used for it.
  always_comb begin
    book_resolved        = stage_q[3];
    book_resolved.parked = 1'b0;
    book_resolved.gap    = 1'b0;
    if (stage_q[3].kind == SLOT_REPLACE_ADD) begin
      book_resolved.tracked = stage_q[4].tracked;
      book_resolved.book    = stage_q[4].book;
      book_resolved.epoch   = stage_q[4].epoch;
      book_resolved.parked  = stage_q[4].parked;
    end else if (stage_q[3].kind == SLOT_ENGINE) begin
      book_resolved.tracked = 1'b0;
      book_resolved.book    = stage_q[3].eng.book;
      book_resolved.epoch   = '0;
    end else begin
      book_resolved.tracked = book.tracked;
      book_resolved.book    = book.book;
      book_resolved.epoch   = bookst.epoch_s3;
      book_resolved.gap     = book.gap;
      book_resolved.parked  = s3_park;
    end
    book_resolved.valid = stage_q[3].valid && !book_resolved.parked;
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
    stage_d[12].far_full     = level.valid && level.far_full;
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

endmodule
