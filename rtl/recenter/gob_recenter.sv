// Window recentering and far pulls

module gob_recenter
  import gob_pkg::*;
  import gob_recenter_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          gob_pipe_if.unit       pipe,
          gob_rc_if.recenter     rc,
          gob_eng_if.engine      eng,
          gob_claim_if.engine    claim,
          gob_lvleng_if.engine   lvl,
          gob_fareng_if.engine   far_rc0,
          gob_fareng_if.engine   far_rc1,
          gob_fareng_if.engine   far_pull,
          gob_far_if.monitor     far_mon,
          gob_bookst_if.recenter bookst,
          gob_stat_if.recenter   stat
);

  localparam int unsigned RC = 2;

  logic         [    STAMP_W-1:0] now;
  logic                           head_valid;
  trig_entry_t                    head;
  logic                           pop;
  logic                           requeue;
  logic                           covered;
  logic         [         RC-1:0] unread;
  logic         [         RC-1:0] engine_side;
  logic                           head_alone;
  logic         [         RC-1:0] start;
  logic         [         RC-1:0] idle;
  logic         [         RC-1:0] busy;
  logic         [     BOOK_W-1:0] book            [RC];
  logic         [         RC-1:0] release_req;
  logic         [   PARK_Q_W-1:0] free_queue      [RC];
  logic         [         RC-1:0] release_ok;
  logic         [         RC-1:0] slot_req;
  gob_eng_cmd_t                   slot_cmd        [RC];
  logic         [  LVL_ROW_W-1:0] wdata           [RC];
  bucket_t                        wr_win_bucket   [RC];
  logic         [   BM_ROW_W-1:0] wr_bitmap       [RC];
  gob_pulled_t  [PULL_LEVELS-1:0] fill_level      [RC];
  logic         [   OFFSET_W-1:0] fill_from       [RC];
  logic                           fill_s11;
  logic                           fill_engine;
  logic                           side_engine;
  gob_pulled_t  [PULL_LEVELS-1:0] pull_level;
  logic         [   OFFSET_W-1:0] pull_merge_from;
  logic         [         RC-1:0] stale_pending;
  logic         [         RC-1:0] stale_ack;
  logic         [         RC-1:0] done_jump;
  logic         [           15:0] done_cycles     [RC];
  logic         [         RC-1:0] done_moved;
  logic         [         RC-1:0] released;

  logic         [            1:0] phase;
  logic         [     BOOK_W-1:0] pull_book;
  logic         [         RC-1:0] pull_wait;
  logic                           pull_slot_req;
  gob_eng_cmd_t                   pull_slot_cmd;

  // Cycle count for trigger stamps, and the epoch lookup taken in turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now   <= '0;
      phase <= '0;
    end else begin
      now   <= now + 1'b1;
      phase <= (phase == 2'd2) ? 2'd0 : phase + 1'b1;
    end
  end

  assign bookst.rc_book = (phase == 2'd0) ? book[0] : (phase == 2'd1) ? book[1] : pull_book;

  // Trigger queue
  gob_rc_trigq u_trigq (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .trig      (rc.trig && !covered),
      .trig_book (rc.trig_book),
      .trig_side (rc.trig_side),
      .head_valid(head_valid),
      .head      (head),
      .head_alone(head_alone),
      .pop       (pop),
      .requeue   (requeue)
  );

  // Drop a trigger for a side that an engine has claimed and not yet read. Every slot that can
  // raise one passes S12 before the book is quiet, so the engine's read sees its effect.
  always_comb begin
    covered = 1'b0;
    for (int unsigned e = 0; e < RC; e++) begin
      if (unread[e] && book[e] == rc.trig_book && engine_side[e] == rc.trig_side) begin
        covered = 1'b1;
      end
    end
  end

  // Start an idle engine on the head trigger unless the other engine holds its book
  always_comb begin
    start = '0;
    if (head_valid) begin
      if (idle[0] && !(busy[1] && book[1] == head.book)) begin
        start[0] = 1'b1;
      end else if (idle[1] && !(busy[0] && book[0] == head.book)) begin
        start[1] = 1'b1;
      end
    end
  end

  assign pop = start != '0;

  // Send a head whose book is taken to the back while an engine is idle and others wait
  assign requeue = head_valid && !pop && idle != '0 && !head_alone;

  // Count a cycle with a trigger that found no engine or no queue
  always_comb begin
    stat.trig_wait = head_valid && !pop;
    for (int unsigned e = 0; e < RC; e++) begin
      if (claim.claim_req[e] && !claim.claim_gnt[e]) begin
        stat.trig_wait = 1'b1;
      end
    end
  end

  // Engines
  gob_rc_engine #(
      .ENGINE(ENG_RECENTER0)
  ) u_engine0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .pipe          (pipe),
      .start         (start[0]),
      .start_entry   (head),
      .idle          (idle[0]),
      .busy          (busy[0]),
      .book          (book[0]),
      .side          (engine_side[0]),
      .unread        (unread[0]),
      .claim_req     (claim.claim_req[0]),
      .claim_gnt     (claim.claim_gnt[0]),
      .claim_queue   (claim.claim_queue[0]),
      .quiet         (claim.quiet),
      .release_req   (release_req[0]),
      .release_queue (free_queue[0]),
      .release_ok    (release_ok[0]),
      .pull_wait     (pull_wait[0]),
      .epoch_sel     (phase == 2'd0),
      .epoch_in      (bookst.rc_epoch),
      .slot_req      (slot_req[0]),
      .slot_cmd      (slot_cmd[0]),
      .slot_gnt      (eng.gnt[ENG_RECENTER0]),
      .lvl_rvalid    (lvl.rvalid),
      .lvl_rdata     (lvl.rdata),
      .lvl_wdata     (wdata[0]),
      .lvl_fill_valid(lvl.fill_valid),
      .lvl_fill_data (lvl.fill_data),
      .st_valid      (rc.st_valid),
      .st_win_bucket (rc.st_win_bucket),
      .st_bitmap     (rc.st_bitmap),
      .st_best_valid (rc.st_best_valid),
      .st_best       (rc.st_best),
      .wr_win_bucket (wr_win_bucket[0]),
      .st_tail_valid (rc.st_tail_valid),
      .st_tail       (rc.st_tail),
      .wr_bitmap     (wr_bitmap[0]),
      .fill_level    (fill_level[0]),
      .fill_from     (fill_from[0]),
      .far           (far_rc0),
      .stale_pending (stale_pending[0]),
      .stale_ack     (stale_ack[0]),
      .done_jump     (done_jump[0]),
      .done_cycles   (done_cycles[0]),
      .done_moved    (done_moved[0])
  );

  gob_rc_engine #(
      .ENGINE(ENG_RECENTER1)
  ) u_engine1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .pipe          (pipe),
      .start         (start[1]),
      .start_entry   (head),
      .idle          (idle[1]),
      .busy          (busy[1]),
      .book          (book[1]),
      .side          (engine_side[1]),
      .unread        (unread[1]),
      .claim_req     (claim.claim_req[1]),
      .claim_gnt     (claim.claim_gnt[1]),
      .claim_queue   (claim.claim_queue[1]),
      .quiet         (claim.quiet),
      .release_req   (release_req[1]),
      .release_queue (free_queue[1]),
      .release_ok    (release_ok[1]),
      .pull_wait     (pull_wait[1]),
      .epoch_sel     (phase == 2'd1),
      .epoch_in      (bookst.rc_epoch),
      .slot_req      (slot_req[1]),
      .slot_cmd      (slot_cmd[1]),
      .slot_gnt      (eng.gnt[ENG_RECENTER1]),
      .lvl_rvalid    (lvl.rvalid),
      .lvl_rdata     (lvl.rdata),
      .lvl_wdata     (wdata[1]),
      .lvl_fill_valid(lvl.fill_valid),
      .lvl_fill_data (lvl.fill_data),
      .st_valid      (rc.st_valid),
      .st_win_bucket (rc.st_win_bucket),
      .st_bitmap     (rc.st_bitmap),
      .st_best_valid (rc.st_best_valid),
      .st_best       (rc.st_best),
      .wr_win_bucket (wr_win_bucket[1]),
      .st_tail_valid (rc.st_tail_valid),
      .st_tail       (rc.st_tail),
      .wr_bitmap     (wr_bitmap[1]),
      .fill_level    (fill_level[1]),
      .fill_from     (fill_from[1]),
      .far           (far_rc1),
      .stale_pending (stale_pending[1]),
      .stale_ack     (stale_ack[1]),
      .done_jump     (done_jump[1]),
      .done_cycles   (done_cycles[1]),
      .done_moved    (done_moved[1])
  );

  for (genvar e = 0; e < RC; e++) begin : g_claim_book
    assign claim.claim_book[e] = book[e];
  end

  // Pull engine
  gob_rc_pull u_pull (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe            (pipe),
      .pull_req        (rc.pull_req),
      .pull_book       (rc.pull_book),
      .pull_side       (rc.pull_side),
      .pull_from       (rc.pull_from),
      .pull_wait       (rc.pull_wait),
      .pull_second_req (rc.pull_second_req),
      .pull_second_from(rc.pull_second_from),
      .pull_published  (rc.pull_published),
      .mon_wr          (far_mon.wr),
      .mon_level       (far_mon.new_level),
      .mon_full        (far_mon.full),
      .rc_claimed      (busy & ~claim.claim_req),
      .rc_book         (book),
      .rc_wait         (pull_wait),
      .book            (pull_book),
      .epoch_sel       (phase == 2'd2),
      .epoch_in        (bookst.rc_epoch),
      .far             (far_pull),
      .slot_req        (pull_slot_req),
      .slot_cmd        (pull_slot_cmd),
      .slot_gnt        (eng.gnt[ENG_FAR_PULL]),
      .merge_level     (pull_level),
      .merge_from      (pull_merge_from),
      .merge_held      (rc.merge_held),
      .merge_locate    (rc.merge_locate),
      .merge_seq       (rc.merge_seq),
      .merge_timestamp (rc.merge_timestamp),
      .clear_hold      (bookst.clear_hold)
  );

  // Decode the engine slots of S11 and S12 from the stage before, so that the data toward the
  // side stage and the level store leaves through one mux from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_s11    <= 1'b0;
      fill_engine <= 1'b0;
      side_engine <= 1'b0;
    end else begin
      fill_s11 <= pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE && pipe.s[10].eng.side_we &&
          (pipe.s[10].engine == ENG_RECENTER0 || pipe.s[10].engine == ENG_RECENTER1);
      fill_engine <= pipe.s[10].engine == ENG_RECENTER1;
      side_engine <= pipe.s[11].engine == ENG_RECENTER1;
    end
  end

  // Give the side stage the fill list of the engine whose side_we slot is in S11, and the pulled
  // levels otherwise
  assign rc.merge_fill = fill_s11;
  assign rc.merge_level = !fill_s11 ? pull_level : fill_engine ? fill_level[1] : fill_level[0];
  assign rc.merge_from = !fill_s11 ? pull_merge_from : fill_engine ? fill_from[1] : fill_from[0];

  // Drive the engine slot requests; the snapshot entry belongs to its own unit
  assign eng.req[ENG_RECENTER0] = slot_req[0];
  assign eng.req[ENG_RECENTER1] = slot_req[1];
  assign eng.req[ENG_FAR_PULL] = pull_slot_req;
  assign eng.cmd[ENG_RECENTER0] = slot_cmd[0];
  assign eng.cmd[ENG_RECENTER1] = slot_cmd[1];
  assign eng.cmd[ENG_FAR_PULL] = pull_slot_cmd;

  // Row written at S11 and side state written at S12, from the engine that owns the slot
  assign lvl.wdata = fill_engine ? wdata[1] : wdata[0];

  always_comb begin
    if (side_engine) begin
      rc.wr_win_bucket = wr_win_bucket[1];
      rc.wr_bitmap     = wr_bitmap[1];
    end else begin
      rc.wr_win_bucket = wr_win_bucket[0];
      rc.wr_bitmap     = wr_bitmap[0];
    end
  end

  // Release one engine a cycle, so the counters see every move
  assign release_ok[0] = 1'b1;
  assign release_ok[1] = !release_req[0];
  assign released      = release_req & release_ok;

  always_comb begin
    claim.release_queue = '0;
    for (int unsigned e = 0; e < RC; e++) begin
      if (released[e]) begin
        claim.release_queue[free_queue[e]] = 1'b1;
      end
    end
  end

  always_comb begin
    stat.slide_done = 1'b0;
    stat.jump_done  = 1'b0;
    stat.rc_cycles  = '0;
    for (int unsigned e = 0; e < RC; e++) begin
      if (released[e] && done_moved[e]) begin
        stat.slide_done = !done_jump[e];
        stat.jump_done  = done_jump[e];
        stat.rc_cycles  = done_cycles[e];
      end
    end
  end

  // Report one dropped eviction a cycle
  assign stale_ack[0]         = stale_pending[0];
  assign stale_ack[1]         = stale_pending[1] && !stale_pending[0];
  assign bookst.rc_stale      = stale_pending != '0;
  assign bookst.rc_stale_book = stale_pending[0] ? book[0] : book[1];

endmodule
