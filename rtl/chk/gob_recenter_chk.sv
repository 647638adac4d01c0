// Recentering checks

module gob_recenter_chk
  import gob_pkg::*;
  import gob_recenter_pkg::*;
#(
    parameter  int unsigned CLAIM_BOUND = 8192,
    localparam int unsigned FAR_REQ_W   = $bits(far_req_t)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [            1:0]              busy,
    input logic         [            1:0]              unread,
    input logic         [     BOOK_W-1:0]              book             [         2],
    input logic         [            1:0]              claim_req,
    input logic         [     BOOK_W-1:0]              claim_book       [         2],
    input logic         [            1:0]              claim_gnt,
    input logic         [   PARK_Q_W-1:0]              claim_queue      [         2],
    input logic         [PARK_QUEUES-1:0]              release_queue,
    input logic         [            2:0]              slot_req,
    input gob_eng_cmd_t [            2:0]              slot_cmd,
    input logic         [            2:0]              slot_gnt,
    input logic         [            2:0]              far_req,
    input logic         [            2:0]              far_gnt,
    input logic         [            2:0]              far_rsp,
    input logic         [3*FAR_REQ_W-1:0]              far_cmd,
    input logic         [            2:0][ BOOK_W-1:0] far_book,
    input logic         [            2:0]              far_side,
    input logic         [            2:0][EPOCH_W-1:0] far_epoch,
    input logic                                        trig,
    input logic                                        trig_jump,
    input logic                                        slide_done,
    input logic                                        jump_done,
    input logic         [           15:0]              rc_cycles,
    input logic                                        merge_s11,
    input logic                                        merge_fill,
    input logic         [   OFFSET_W-1:0]              merge_from,
    input bucket_t                                     fill_window,
    input gob_pulled_t  [PULL_LEVELS-1:0]              merge_level,
    input logic                                        merge_side,
    input logic                                        row_read_s10,
    input logic                                        row_rvalid,
    input gob_slot_t                                   stage            [  1:STAGES],
    input logic                                        st_valid,
    input logic         [            1:0]              st_best_valid,
    input logic         [   OFFSET_W-1:0]              st_best          [         2],
    input logic         [            1:0]              st_tail_valid,
    input logic         [   OFFSET_W-1:0]              st_tail          [         2],
    input logic                                        pull_head_kept,
    input logic                                        pull_merge_asked,
    input logic         [   OFFSET_W-1:0]              pull_merge_from,
    input logic                                        pull_merge_held,
    input logic         [ PULL_QUEUE-1:0]              pull_queued,
    input pull_entry_t                                 pull_entry       [PULL_QUEUE],
    input logic         [2*NUM_BOOKS-1:0]              backlog_waiting,
    input logic                                        backlog_push,
    input logic         [     BOOK_W-1:0]              backlog_push_book,
    input logic         [PARK_QUEUES-1:0]              clear_hold
);

  localparam int unsigned OUT_W = TAG_W + 2;

  logic         [          1:0] holding;
  logic         [ PARK_Q_W-1:0] held_queue     [2];
  int unsigned                  held_cycles    [2];
  logic         [    OUT_W-1:0] outstanding    [3];
  logic         [   BOOK_W-1:0] claim_book_last[2];
  gob_eng_cmd_t [          2:0] slot_cmd_last;
  logic         [FAR_REQ_W-1:0] far_cmd_last   [3];

  // Keep last cycle's requests to check that a waiting request holds
  always_ff @(posedge clk) begin
    claim_book_last[0] <= claim_book[0];
    claim_book_last[1] <= claim_book[1];
    slot_cmd_last      <= slot_cmd;
    for (int unsigned port = 0; port < 3; port++) begin
      far_cmd_last[port] <= far_cmd[port*FAR_REQ_W+:FAR_REQ_W];
    end
  end

  gob_far_op_e pull_op;

  // The operation leads the pull port's request
  assign pull_op = gob_far_op_e'(far_cmd[3*FAR_REQ_W-1-:2]);

  // Track each engine's claim from grant to release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding        <= '0;
      held_cycles[0] <= 0;
      held_cycles[1] <= 0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (claim_gnt[e]) begin
          holding[e]     <= 1'b1;
          held_queue[e]  <= claim_queue[e];
          held_cycles[e] <= 0;
        end else if (holding[e] && release_queue[held_queue[e]]) begin
          holding[e] <= 1'b0;
        end else if (holding[e]) begin
          held_cycles[e] <= held_cycles[e] + 1;
        end
      end
    end
  end

  // Count far requests in flight on each port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < 3; port++) begin
        outstanding[port] <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < 3; port++) begin
        outstanding[port] <= outstanding[port] + OUT_W'(far_req[port] && far_gnt[port]) -
                             OUT_W'(far_rsp[port]);
      end
    end
  end

  // One engine per book
  a_one_engine_per_book :
  assert property (@(posedge clk) disable iff (!rst_n) busy == 2'b11 |-> book[0] != book[1]);

  // Claims and releases paired
  a_claim_granted_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_gnt[0] |-> claim_req[0] && !holding[0]);

  a_claim_granted_on_request1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_gnt[1] |-> claim_req[1] && !holding[1]);

  a_distinct_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
    holding == 2'b11 |-> held_queue[0] != held_queue[1]);

  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_release
    a_release_held_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_queue[q] |-> (holding[0] && held_queue[0] == PARK_Q_W'(unsigned'(q))) ||
                           (holding[1] && held_queue[1] == PARK_Q_W'(unsigned'(q))));
  end

  a_release_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_queue));

  // Requests held until granted
  for (genvar e = 0; e < 2; e++) begin : g_claim_hold
    a_claim_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      claim_req[e] && !claim_gnt[e] |=> claim_req[e] && claim_book[e] == claim_book_last[e]);
  end

  for (genvar e = 0; e < 3; e++) begin : g_slot_hold
    a_slot_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_req[e] && !slot_gnt[e] |=> slot_req[e] && slot_cmd[e] == slot_cmd_last[e]);

    a_slot_row_pairs :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_req[e] && slot_cmd[e].lvl_we && slot_cmd[e].lvl_re |-> slot_cmd[e].rrow == slot_cmd[e].wrow);
  end

  for (genvar port = 0; port < 3; port++) begin : g_far
    a_far_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      far_req[port] && !far_gnt[port] |=> far_req[port] &&
        far_cmd[port*FAR_REQ_W+:FAR_REQ_W] == far_cmd_last[port] &&
        far_book[port] == $past(
        far_book[port]
    ) && far_side[port] == $past(
        far_side[port]
    ) && far_epoch[port] == $past(
        far_epoch[port]
    ));

    // Responses counted against requests
    a_far_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n) far_rsp[port] |-> outstanding[port] != '0);

    a_far_in_flight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[port] <= OUT_W'(TAGS));
  end

  a_pull_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    far_req[2] |-> pull_op == FAR_LOOKUP || pull_op == FAR_NEAREST);

  // Trigger-to-release figures and the claim bound
  a_one_move_report :
  assert property (@(posedge clk) disable iff (!rst_n) !(slide_done && jump_done));

  for (genvar e = 0; e < 2; e++) begin : g_bound
    a_claim_released :
    assert property (@(posedge clk) disable iff (!rst_n) holding[e] |-> held_cycles[e] < CLAIM_BOUND);
  end

  // Cover both trigger kinds. The engines take the kind of a move from the side they read.
  c_slide_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trig && !trig_jump);

  c_jump_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trig && trig_jump);

  c_slide_in_limit :
  cover property (@(posedge clk) disable iff (!rst_n) slide_done && rc_cycles <= 16'd400);

  c_jump_in_limit :
  cover property (@(posedge clk) disable iff (!rst_n) jump_done && rc_cycles <= 16'd1200);

  c_two_engines :
  cover property (@(posedge clk) disable iff (!rst_n) busy == 2'b11);

  // No pull merge of a book between its engine's side read and its release, because the engine
  // moves far levels that the pulled list would miss
  for (genvar e = 0; e < 2; e++) begin : g_merge_apart
    a_merge_not_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
      busy[e] && !unread[e] && slot_req[2] |-> slot_cmd[2].book != book[e]);

    for (genvar k = 1; k <= 12; k++) begin : g_stage
      a_merge_not_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
        busy[e] && !unread[e] && stage[k].valid && stage[k].kind == SLOT_ENGINE &&
          stage[k].engine == ENG_FAR_PULL && stage[k].eng.pull_merge |-> stage[k].eng.book != book[e]);
    end
  end

  // Level row of an engine read present at S10
  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) row_read_s10 |-> row_rvalid);

  // Side read of a recentering engine at least nine slots behind a side write of its book
  for (genvar k = 2; k <= 9; k++) begin : g_read_gap
    a_side_read_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage[1].valid && stage[1].kind == SLOT_ENGINE && stage[1].eng.side_re &&
        (stage[1].engine == ENG_RECENTER0 || stage[1].engine == ENG_RECENTER1) &&
        stage[k].valid && stage[k].kind == SLOT_ENGINE && stage[k].eng.book == stage[1].eng.book
        |-> !(stage[k].eng.side_we || stage[k].eng.side_zero || stage[k].eng.pull_merge));
  end

  // Side state: a cache tail is no better than its best
  for (genvar side = 0; side < 2; side++) begin : g_state
    a_tail_behind_best :
    assert property (@(posedge clk) disable iff (!rst_n)
      st_valid && st_tail_valid[side] && st_best_valid[side] |-> rank_of(
        1'(side), st_best[side]
    ) <= rank_of(
        1'(side), st_tail[side]
    ));
  end

  // Merged levels form a prefix in price order
  for (genvar k = 1; k < PULL_LEVELS; k++) begin : g_merge
    a_merge_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_s11 && merge_level[k].valid |-> merge_level[k-1].valid &&
        rank_of(
        merge_side, merge_level[k-1].offset
    ) < rank_of(
        merge_side, merge_level[k].offset
    ));
  end

  // Release fill. From an engine's side read to its side write no slot changes the cache of its
  // book, so the tail that the read gave still ends the cache when the list is merged.
  logic [         1:0] reading;
  logic [         1:0] kept_valid;
  logic [OFFSET_W-1:0] kept_tail   [2];
  logic                fill_engine;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (stage[6].valid && stage[6].kind == SLOT_ENGINE && stage[6].eng.side_re &&
            stage[6].engine == gob_engine_e'(e) && st_valid) begin
          reading[e]    <= 1'b1;
          kept_valid[e] <= st_tail_valid[stage[6].eng.side];
          kept_tail[e]  <= st_tail[stage[6].eng.side];
        end else if ((stage[12].valid && stage[12].kind == SLOT_ENGINE && stage[12].eng.side_we &&
                      stage[12].engine == gob_engine_e'(e)) ||
                     (holding[e] && release_queue[held_queue[e]])) begin
          reading[e] <= 1'b0;
        end
      end
    end
  end

  assign fill_engine = stage[11].engine == ENG_RECENTER1;

  for (genvar e = 0; e < 2; e++) begin : g_fill_cache
    a_fill_cache_kept_main :
    assert property (@(posedge clk) disable iff (!rst_n)
      reading[e] && stage[11].valid && stage[11].tracked && !stage[11].parked &&
        stage[11].kind != SLOT_ENGINE |-> stage[11].book != book[e]);

    a_fill_cache_kept_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
      reading[e] && stage[11].valid && stage[11].kind == SLOT_ENGINE &&
        stage[11].engine != gob_engine_e'(e) &&
        (stage[11].eng.side_we || stage[11].eng.side_zero || stage[11].eng.pull_merge)
        |-> stage[11].eng.book != book[e]);
  end

  a_fill_in_side_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_fill |-> stage[11].valid && stage[11].kind == SLOT_ENGINE && stage[11].eng.side_we &&
      (stage[11].engine == ENG_RECENTER0 || stage[11].engine == ENG_RECENTER1));

  a_fill_from_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_fill |-> reading[fill_engine] && merge_from == (kept_valid[fill_engine] ?
      kept_tail[fill_engine] : (stage[11].eng.side == SIDE_ASK) ? '0 : OFFSET_W'(RANGE_TICKS - 1)));

  for (genvar k = 0; k < PULL_LEVELS; k++) begin : g_fill
    a_fill_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_fill && merge_level[k].valid |-> !outside_window(
        fill_window, merge_level[k].offset
    ));

    a_fill_past_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_fill && merge_level[k].valid && kept_valid[fill_engine] |-> rank_of(
        stage[11].eng.side, merge_level[k].offset
    ) > rank_of(
        stage[11].eng.side, merge_from
    ));

    if (k > 0) begin : g_order
      a_fill_prefix :
      assert property (@(posedge clk) disable iff (!rst_n)
        merge_fill && merge_level[k].valid |-> merge_level[k-1].valid && rank_of(
          stage[11].eng.side, merge_level[k-1].offset
      ) < rank_of(
          stage[11].eng.side, merge_level[k].offset
      ));
    end
  end

  c_fill_listed :
  cover property (@(posedge clk) disable iff (!rst_n) merge_fill && merge_level[0].valid);

  c_fill_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_fill && merge_level[PULL_LEVELS-1].valid);

  // Keep the pull queue's copy of its head book side equal to the head entry
  a_pull_head_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pull_head_kept);

  // Keep the offset that the pulled list follows from the merge request to the merge
  logic                merge_asked_last;
  logic [OFFSET_W-1:0] merge_from_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_asked_last <= 1'b0;
    end else begin
      merge_asked_last <= pull_merge_asked;
    end
    merge_from_last <= pull_merge_from;
  end

  a_merge_from_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pull_merge_asked && merge_asked_last |-> pull_merge_from == merge_from_last);

  // Held views across a CLEAR. From the CLEAR's S13 until its park queue is let go, every held
  // view of its book, queued, waiting in the backlog, merging or raised again by its merge, keeps
  // clear_hold high in each cycle in which no tracked slot of the book is in S4 to S14. That is
  // when the queue can be quiet, the first time two cycles after the CLEAR is in S13.
  logic [PARK_QUEUES-1:0] clear_open;
  logic [     BOOK_W-1:0] clear_book      [PARK_QUEUES];
  logic [PARK_QUEUES-1:0] clear_quiet;
  logic [PARK_QUEUES-1:0] clear_held_view;
  logic [            1:0] merge_held_late;
  logic [     BOOK_W-1:0] merge_book_late [          2];
  logic                   clear_s13;

  assign clear_s13 = stage[13].valid && stage[13].tracked && !stage[13].parked &&
                     stage[13].kind == SLOT_EVENT && stage[13].evt.etype == EV_CLEAR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_held_late <= '0;
    end else begin
      merge_held_late <= {
        merge_held_late[0], merge_s11 && stage[11].engine == ENG_FAR_PULL && pull_merge_held
      };
    end
    merge_book_late[0] <= stage[11].eng.book;
    merge_book_late[1] <= merge_book_late[0];
  end

  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      clear_quiet[q] = 1'b1;
      for (int unsigned k = 4; k <= STAGES; k++) begin
        if (stage[k].valid && stage[k].tracked && stage[k].book == clear_book[q]) begin
          clear_quiet[q] = 1'b0;
        end
      end
      clear_held_view[q] = backlog_waiting[{1'b0, clear_book[q]}] ||
                           backlog_waiting[{1'b1, clear_book[q]}] ||
                           (backlog_push && backlog_push_book == clear_book[q]) ||
                           (merge_s11 && stage[11].engine == ENG_FAR_PULL && pull_merge_held &&
                            stage[11].eng.book == clear_book[q]);
      for (int unsigned k = 0; k < 2; k++) begin
        if (merge_held_late[k] && merge_book_late[k] == clear_book[q]) begin
          clear_held_view[q] = 1'b1;
        end
      end
      for (int unsigned e = 0; e < PULL_QUEUE; e++) begin
        if (pull_queued[e] && pull_entry[e].book == clear_book[q] && pull_entry[e].held &&
            !pull_entry[e].cleared) begin
          clear_held_view[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_open <= '0;
    end else begin
      for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
        if (clear_s13 && stage[13].park_queue == PARK_Q_W'(q)) begin
          clear_open[q] <= 1'b1;
        end else if (clear_quiet[q] && !clear_hold[q]) begin
          clear_open[q] <= 1'b0;
        end
      end
    end
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (clear_s13 && stage[13].park_queue == PARK_Q_W'(q)) begin
        clear_book[q] <= stage[13].book;
      end
    end
  end

  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_clear_hold
    a_clear_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear_open[q] && clear_quiet[q] && clear_held_view[q] |-> clear_hold[q]);

    c_clear_held :
    cover property (@(posedge clk) disable iff (!rst_n) clear_open[q] && clear_hold[q]);
  end

  // A CLEAR never meets a request tagged by an earlier CLEAR of its book, because that CLEAR
  // waits for it and the later one waits behind it in the park queue
  for (genvar e = 0; e < PULL_QUEUE; e++) begin : g_clear_once
    a_clear_tag_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear_s13 && pull_queued[e] && pull_entry[e].tag_valid
        |-> pull_entry[e].book != stage[13].book);
  end

endmodule
