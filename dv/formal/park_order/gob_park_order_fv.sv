// Park order proof harness

module gob_park_order_fv
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event input: type ADD, REPLACE or CLEAR, and the book
    input logic              s_axis_tvalid,
    input logic [       1:0] beat_kind,
    input logic [BOOK_W-1:0] beat_book,

    // Engine requests, claims and releases
    input logic [    ENGINES-1:0] eng_req,
    input logic [            1:0] claim_req,
    input logic [     BOOK_W-1:0] claim_book0,
    input logic [     BOOK_W-1:0] claim_book1,
    input logic [PARK_QUEUES-1:0] claim_release,
    input logic [PARK_QUEUES-1:0] clear_release,

    // Book under watch, held for the whole trace
    input logic [BOOK_W-1:0] watch_book
);

  localparam int unsigned VERSION_W = 4;

  gob_evt_if evt_bus ();
  gob_eng_if eng_bus ();
  gob_claim_if claim_bus ();
  gob_clear_if clear_bus ();
  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_bookst_if bookst_bus ();
  gob_ord_if ord_bus ();
  gob_level_if level_bus ();
  gob_stat_if stat_bus ();

  logic                       first_q = 1'b1;
  logic                       tready_q;
  logic                       fire;
  logic                       evt_valid_q;
  gob_event_t                 evt_q;
  logic                       held_q;
  gob_event_t                 held_beat_q;
  logic       [   BOOK_W-1:0] watch_book_q;
  logic       [VERSION_W-1:0] version_q;
  logic       [VERSION_W-1:0] passed_q;
  logic       [  ENGINES-1:0] eng_wait_q;
  logic       [          1:0] claim_wait_q;
  logic       [   BOOK_W-1:0] claim_book_q   [2];
  logic                       watch_pass;
  gob_event_t                 beat;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // Hold the watched book
  always_ff @(posedge clk) begin
    watch_book_q <= watch_book;
  end

  always_comb begin
    assume (first_q || watch_book == watch_book_q);
  end

  // Model the ingress handshake: tready registered from the plan, a refused beat held
  assign fire = s_axis_tvalid && tready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q    <= 1'b0;
      evt_valid_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      tready_q    <= evt_bus.accept_next;
      evt_valid_q <= fire;
      held_q      <= s_axis_tvalid && !tready_q;
    end
    held_beat_q <= beat;
    if (fire) begin
      evt_q <= beat;
    end
  end

  always_comb begin
    assume (!held_q || (s_axis_tvalid && beat == held_beat_q));
  end

  assign evt_bus.valid          = evt_valid_q;
  assign evt_bus.evt            = evt_q;
  assign evt_bus.beat_accept    = fire;
  assign evt_bus.replace_accept = fire && beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept   = fire && beat.etype == EV_CLEAR;
  assign evt_bus.held_not_clear = s_axis_tvalid && !tready_q && beat.etype != EV_CLEAR;
  assign evt_bus.steal          = 1'b0;

  // Build beats from the fields that steer parking, numbering the watched book's beats
  // Every other field is a constant, so the solver carries no state for it.
  always_comb begin
    beat        = '0;
    beat.etype  = (beat_kind == 2'd1) ? EV_REPLACE : (beat_kind == 2'd2) ? EV_CLEAR : EV_ADD;
    beat.locate = LOCATE_W'(beat_book);
    if (beat_book == watch_book_q) begin
      beat.seq = SEQ_W'(version_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version_q <= '0;
    end else if (fire && beat.locate[BOOK_W-1:0] == watch_book_q) begin
      version_q <= version_q + 1'b1;
    end
  end

  // Resolve every event to the book of its locate
  assign book_bus.tracked    = 1'b1;
  assign book_bus.book       = pipe.s[3].evt.locate[BOOK_W-1:0];
  assign book_bus.gap        = 1'b0;
  assign book_bus.offset     = '0;
  assign book_bus.price_ok   = 1'b0;
  assign book_bus.base       = '0;

  assign bookst_bus.epoch_s3 = '0;

  assign ord_bus.exc         = EXC_NONE;
  assign ord_bus.ord_hit     = 1'b0;
  assign ord_bus.ord_loc     = '0;
  assign ord_bus.repl_ok     = 1'b0;
  assign ord_bus.lvl_valid   = 1'b0;
  assign ord_bus.side        = 1'b0;
  assign ord_bus.offset      = '0;
  assign ord_bus.lvl_add     = 1'b0;
  assign ord_bus.lvl_qty     = '0;
  assign ord_bus.lvl_cnt     = 1'b0;

  assign level_bus.valid     = 1'b0;
  assign level_bus.old_level = '0;
  assign level_bus.new_level = '0;
  assign level_bus.overflow  = 1'b0;
  assign level_bus.far_full  = 1'b0;

  // Hold each engine request and claim until its grant, and release only quiet queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_wait_q   <= '0;
      claim_wait_q <= '0;
    end else begin
      eng_wait_q   <= eng_req & ~eng_bus.gnt;
      claim_wait_q <= claim_req & ~claim_bus.claim_gnt;
    end
    claim_book_q[0] <= claim_book0;
    claim_book_q[1] <= claim_book1;
  end

  always_comb begin
    assume ((eng_wait_q & ~eng_req) == '0);
    assume ((claim_wait_q & ~claim_req) == '0);
    assume (!claim_wait_q[0] || claim_book0 == claim_book_q[0]);
    assume (!claim_wait_q[1] || claim_book1 == claim_book_q[1]);
    assume (((claim_release | clear_release) & ~claim_bus.quiet) == '0);
    assume (rst_n || (eng_req == '0 && claim_req == '0));
  end

  assign eng_bus.req             = eng_req;
  assign eng_bus.cmd             = '{default: '0};
  assign claim_bus.claim_req     = claim_req;
  assign claim_bus.claim_book[0] = claim_book0;
  assign claim_bus.claim_book[1] = claim_book1;
  assign claim_bus.release_queue = claim_release;
  assign clear_bus.release_queue = clear_release;

  // Unit under proof
  gob_hazard u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(1'b1),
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

  // Count the watched book's events as they leave S3 unparked
  assign watch_pass = pipe.s[4].valid && pipe.s[4].kind == SLOT_EVENT && pipe.s[4].tracked
                   && pipe.s[4].book == watch_book_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (watch_pass) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Pass the watched book's events in arrival order, each once
  always_comb begin
    if (rst_n && watch_pass) begin
      a_in_order : assert (pipe.s[4].evt.seq[VERSION_W-1:0] == passed_q);
    end
  end

`ifdef GOB_FV_PROVE
  // Strengthening invariants for the induction, each itself asserted
  // They describe the park queues, the prefetch buffer and the events of the watched book that
  // have not yet passed S4, oldest first: the S4 slot, the entries of the watched book's queue,
  // new events in S3 and S2, the beat in the input stage and a CLEAR held for a free queue.
  localparam int unsigned PARK_SLOTS = PARK_QUEUES * PARK_DEPTH;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam logic [1:0] QUEUE_FREE = 2'd0;
  localparam logic [1:0] QUEUE_RESERVED = 2'd1;
  localparam logic [1:0] QUEUE_BOUND = 2'd2;
  localparam logic [1:0] QUEUE_DRAIN = 2'd3;
  localparam logic [1:0] PLAN_IS_OPEN = 2'd0;
  localparam logic [1:0] PLAN_IS_ADD = 2'd1;
  localparam logic [1:0] PLAN_IS_REPLAY = 2'd3;

  typedef logic [PARK_AW:0] pointer_t;

  logic       [            1:0] queue_state       [PARK_QUEUES];
  logic       [     BOOK_W-1:0] queue_book        [PARK_QUEUES];
  pointer_t                     queue_wr          [PARK_QUEUES];
  pointer_t                     queue_rd          [PARK_QUEUES];
  pointer_t                     queue_fetch       [PARK_QUEUES];
  pointer_t                     queue_used        [PARK_QUEUES];
  logic       [PARK_QUEUES-1:0] queue_bound;
  pointer_t                     queue_ahead       [PARK_QUEUES];
  logic       [            2:0] queue_coming      [PARK_QUEUES];
  gob_event_t                   park_entry        [ PARK_SLOTS];

  logic                         fetch_active;
  logic       [   PARK_Q_W-1:0] fetch_queue;
  logic       [            1:0] fetch_valid;
  logic       [   PARK_Q_W-1:0] fetch_queue_stage [          2];
  logic       [            2:0] fetched;
  logic       [            2:0] in_flight;
  gob_event_t                   fetched_evt       [FETCH_DEPTH];
  logic       [   PARK_Q_W-1:0] fetched_queue     [FETCH_DEPTH];
  gob_event_t                   read_stage;
  gob_event_t                   read_data;

  logic                         watch_queue_found;
  logic       [   PARK_Q_W-1:0] watch_queue;
  logic       [  VERSION_W-1:0] next_version;
  logic       [  VERSION_W-1:0] chain_version;
  logic                         chain_ok;
  logic                         queue_order_ok;
  logic                         entry_book_ok;
  logic                         pointer_ok;
  logic                         one_queue_ok;
  logic                         fetch_ok;
  logic                         replay_ok;
  logic                         plan_ok;

  // Look into the park unit
  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_queue_view
    assign queue_state[q] = u_hazard.u_park.state_q[q];
    assign queue_book[q]  = u_hazard.u_park.book_q[q];
    assign queue_wr[q]    = u_hazard.u_park.wr_q[q];
    assign queue_rd[q]    = u_hazard.u_park.rd_q[q];
    assign queue_fetch[q] = u_hazard.u_park.fetch_ptr_q[q];
  end

  for (genvar a = 0; a < PARK_SLOTS; a++) begin : g_entry_view
    assign park_entry[a] = u_hazard.u_park.u_park_ram.g_flops.mem[a];
  end

  for (genvar i = 0; i < FETCH_DEPTH; i++) begin : g_fetch_view
    assign fetched_evt[i]   = u_hazard.u_park.fetched_evt_q[i];
    assign fetched_queue[i] = u_hazard.u_park.fetched_queue_q[i];
  end

  assign fetch_active         = u_hazard.u_park.active_q;
  assign fetch_queue          = u_hazard.u_park.active_queue_q;
  assign fetch_valid          = u_hazard.u_park.fetch_valid_q;
  assign fetch_queue_stage[0] = u_hazard.u_park.fetch_queue_q[0];
  assign fetch_queue_stage[1] = u_hazard.u_park.fetch_queue_q[1];
  assign fetched              = u_hazard.u_park.fetched_q;
  assign in_flight            = 3'(fetch_valid[0]) + 3'(fetch_valid[1]);
  assign read_stage           = u_hazard.u_park.u_park_ram.g_flops.rd_stage;
  assign read_data            = u_hazard.u_park.ram_rdata;

  function automatic logic watched(input gob_event_t evt, input logic [BOOK_W-1:0] book);
    return evt.locate[BOOK_W-1:0] == book;
  endfunction

  // Compare events by the fields that steer parking and the number, to keep the other bits out
  // of the proof
  function automatic logic [3+BOOK_W+VERSION_W:0] key_of(input gob_event_t evt);
    return {evt.etype, evt.locate[BOOK_W-1:0], evt.seq[VERSION_W-1:0]};
  endfunction

  function automatic logic [PARK_Q_W+PARK_AW-1:0] slot_of(input logic [PARK_Q_W-1:0] queue,
                                                          input pointer_t pointer);
    return {queue, pointer[PARK_AW-1:0]};
  endfunction

  // Count the replays of each queue in S2 and S3 and the entries read ahead of them
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      queue_bound[q] = queue_state[q] == QUEUE_BOUND || queue_state[q] == QUEUE_DRAIN;
      queue_used[q]  = queue_wr[q] - queue_rd[q];
      queue_ahead[q] = '0;
      for (int unsigned k = 2; k <= 3; k++) begin
        if (pipe.s[k].valid && pipe.s[k].kind == SLOT_EVENT && pipe.s[k].replay
            && pipe.s[k].park_queue == PARK_Q_W'(q)) begin
          queue_ahead[q] = queue_ahead[q] + 1'b1;
        end
      end
      if (fetch_active && fetch_queue == PARK_Q_W'(q)) begin
        queue_ahead[q] = queue_ahead[q] + pointer_t'(fetched) + pointer_t'(in_flight);
      end
    end
  end

  // Count the new events of each bound book that may still reach S3
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      queue_coming[q] = '0;
      for (int unsigned k = 2; k <= 3; k++) begin
        if (pipe.s[k].valid && pipe.s[k].kind == SLOT_EVENT && !pipe.s[k].replay && watched(
                pipe.s[k].evt, queue_book[q]
            )) begin
          queue_coming[q] = queue_coming[q] + 1'b1;
        end
      end
      if (evt_valid_q && watched(evt_q, queue_book[q])) begin
        queue_coming[q] = queue_coming[q] + 1'b1;
      end
      if (u_hazard.u_issue.hold_q && watched(u_hazard.u_issue.hold_evt_q, queue_book[q])) begin
        queue_coming[q] = queue_coming[q] + 1'b1;
      end
    end
  end

  // Check the pointers and the room of every queue
  always_comb begin
    pointer_ok = 1'b1;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (32'(queue_used[q]) > PARK_DEPTH
          || (queue_bound[q] && 32'(queue_used[q]) + 32'(queue_coming[q]) > PARK_DEPTH)) begin
        pointer_ok = 1'b0;
      end
      case (queue_state[q])
        QUEUE_FREE, QUEUE_RESERVED: begin
          if (queue_used[q] != '0 || queue_fetch[q] != queue_rd[q]) begin
            pointer_ok = 1'b0;
          end
        end
        QUEUE_BOUND: begin
          if (queue_fetch[q] != queue_rd[q]) begin
            pointer_ok = 1'b0;
          end
        end
        default: begin
          if (queue_fetch[q] - queue_rd[q] != queue_ahead[q] || queue_ahead[q] > queue_used[q]) begin
            pointer_ok = 1'b0;
          end
        end
      endcase
    end
  end

  // Bind each book to one queue at most, and keep only its events there
  always_comb begin
    one_queue_ok  = 1'b1;
    entry_book_ok = 1'b1;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      for (int unsigned p = q + 1; p < PARK_QUEUES; p++) begin
        if (queue_bound[q] && queue_bound[p] && queue_book[q] == queue_book[p]) begin
          one_queue_ok = 1'b0;
        end
      end
      for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
        if (queue_bound[q] && i < 32'(queue_used[q]) && !watched(
                park_entry[slot_of(PARK_Q_W'(q), queue_rd[q]+pointer_t'(i))], queue_book[q]
            )) begin
          entry_book_ok = 1'b0;
        end
      end
    end
  end

  // Keep the read-ahead entries copies of the queue, in order, ahead of the replays
  always_comb begin
    pointer_t first;
    first = queue_fetch[fetch_queue] - pointer_t'(in_flight) - pointer_t'(fetched);
    fetch_ok = 32'(fetched) + 32'(in_flight) <= FETCH_DEPTH;
    if ((fetched != '0 || fetch_valid != '0)
        && !(fetch_active && queue_state[fetch_queue] == QUEUE_DRAIN)) begin
      fetch_ok = 1'b0;
    end
    for (int unsigned i = 0; i < FETCH_DEPTH; i++) begin
      if (i < 32'(fetched) && (fetched_queue[i] != fetch_queue || key_of(
              fetched_evt[i]
          ) != key_of(
              park_entry[slot_of(fetch_queue, first+pointer_t'(i))]
          ))) begin
        fetch_ok = 1'b0;
      end
    end
    if (fetch_valid[1] && (fetch_queue_stage[1] != fetch_queue || key_of(
            read_data
        ) != key_of(
            park_entry[slot_of(fetch_queue, first+pointer_t'(fetched))]
        ))) begin
      fetch_ok = 1'b0;
    end
    if (fetch_valid[0] && (fetch_queue_stage[0] != fetch_queue || key_of(
            read_stage
        ) != key_of(
            park_entry[slot_of(fetch_queue, queue_fetch[fetch_queue]-1'b1)]
        ))) begin
      fetch_ok = 1'b0;
    end
  end

  // Keep every replay in S2 and S3 on a bound queue of its book, and a copy of the head of a
  // draining one
  always_comb begin
    logic                    s3_replay;
    logic     [PARK_Q_W-1:0] s2_queue;
    logic     [PARK_Q_W-1:0] s3_queue;
    pointer_t                s2_pointer;
    s3_replay  = pipe.s[3].valid && pipe.s[3].kind == SLOT_EVENT && pipe.s[3].replay;
    s3_queue   = pipe.s[3].park_queue;
    s2_queue   = pipe.s[2].park_queue;
    s2_pointer = queue_rd[s2_queue] + pointer_t'(s3_replay && s3_queue == s2_queue);
    replay_ok  = 1'b1;
    for (int unsigned k = 2; k <= 3; k++) begin
      if (pipe.s[k].valid && pipe.s[k].kind == SLOT_EVENT && pipe.s[k].replay
          && !(queue_bound[pipe.s[k].park_queue]
               && watched(
              pipe.s[k].evt, queue_book[pipe.s[k].park_queue]
          ))) begin
        replay_ok = 1'b0;
      end
    end
    if (s3_replay && queue_state[s3_queue] == QUEUE_DRAIN && key_of(
            pipe.s[3].evt
        ) != key_of(
            park_entry[slot_of(s3_queue, queue_rd[s3_queue])]
        )) begin
      replay_ok = 1'b0;
    end
    if (pipe.s[2].valid && pipe.s[2].kind == SLOT_EVENT && pipe.s[2].replay
        && queue_state[s2_queue] == QUEUE_DRAIN
        && key_of(
            pipe.s[2].evt
        ) != key_of(
            park_entry[slot_of(s2_queue, s2_pointer)]
        )) begin
      replay_ok = 1'b0;
    end
  end

  // Number the watched book's events that have not yet passed, oldest first
  always_comb begin
    watch_queue_found = 1'b0;
    watch_queue       = '0;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (queue_bound[q] && queue_book[q] == watch_book_q) begin
        watch_queue_found = 1'b1;
        watch_queue       = PARK_Q_W'(q);
      end
    end

    next_version   = passed_q + VERSION_W'(watch_pass);
    queue_order_ok = 1'b1;
    if (watch_queue_found) begin
      for (int unsigned i = 0; i < PARK_DEPTH; i++) begin
        if (i < 32'(queue_used[watch_queue]) && park_entry[slot_of(
                watch_queue, queue_rd[watch_queue]+pointer_t'(i)
            )].seq[VERSION_W-1:0] != next_version + VERSION_W'(i)) begin
          queue_order_ok = 1'b0;
        end
      end
    end

    chain_ok      = 1'b1;
    chain_version = next_version;
    if (watch_queue_found) begin
      chain_version = chain_version + VERSION_W'(queue_used[watch_queue]);
    end
    for (int k = 3; k >= 2; k--) begin
      if (pipe.s[k].valid && pipe.s[k].kind == SLOT_EVENT && !pipe.s[k].replay && watched(
              pipe.s[k].evt, watch_book_q
          )) begin
        if (pipe.s[k].evt.seq[VERSION_W-1:0] != chain_version) begin
          chain_ok = 1'b0;
        end
        chain_version = chain_version + 1'b1;
      end
    end
    if (evt_valid_q && watched(evt_q, watch_book_q)) begin
      if (evt_q.seq[VERSION_W-1:0] != chain_version) begin
        chain_ok = 1'b0;
      end
      chain_version = chain_version + 1'b1;
    end
    if (u_hazard.u_issue.hold_q && watched(u_hazard.u_issue.hold_evt_q, watch_book_q)) begin
      if (u_hazard.u_issue.hold_evt_q.seq[VERSION_W-1:0] != chain_version) begin
        chain_ok = 1'b0;
      end
      chain_version = chain_version + 1'b1;
    end
    if (chain_version != version_q) begin
      chain_ok = 1'b0;
    end
  end

  // Keep the issue plan in step with the handshake, a held CLEAR and a REPLACE in S2
  always_comb begin
    plan_ok = 1'b1;
    if (tready_q && u_hazard.u_issue.plan_next_q != PLAN_IS_OPEN) begin
      plan_ok = 1'b0;
    end
    if (evt_valid_q && !u_hazard.u_issue.wait_new_q
        && u_hazard.u_issue.plan_now_q != PLAN_IS_OPEN) begin
      plan_ok = 1'b0;
    end
    if (u_hazard.u_issue.hold_q && u_hazard.u_issue.hold_evt_q.etype != EV_CLEAR) begin
      plan_ok = 1'b0;
    end
    if (u_hazard.u_issue.wait_new_q && !(evt_valid_q && evt_q.etype == EV_CLEAR && !tready_q)) begin
      plan_ok = 1'b0;
    end
    if (u_hazard.u_issue.hold_q && (evt_valid_q || tready_q)) begin
      plan_ok = 1'b0;
    end

    // A planned replay finds its entry read ahead, unless a rebind has just flushed them all
    if (u_hazard.u_issue.plan_next_q == PLAN_IS_REPLAY
        && 32'(fetched) <= 32'(u_hazard.u_issue.plan_now_q == PLAN_IS_REPLAY)
        && (fetched != '0 || fetch_valid != '0)) begin
      plan_ok = 1'b0;
    end
    if (evt_valid_q && evt_q.etype == EV_REPLACE
        && u_hazard.u_issue.plan_next_q != PLAN_IS_ADD) begin
      plan_ok = 1'b0;
    end
    if (pipe.s[2].valid && pipe.s[2].kind == SLOT_EVENT && pipe.s[2].evt.etype == EV_REPLACE
        && u_hazard.u_issue.plan_now_q != PLAN_IS_ADD) begin
      plan_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_plan : assert (plan_ok);
      a_pointers : assert (pointer_ok);
      a_one_queue : assert (one_queue_ok);
      a_entry_book : assert (entry_book_ok);
      a_fetched : assert (fetch_ok);
      a_replay_head : assert (replay_ok);
      a_queue_order : assert (queue_order_ok);
      a_chain : assert (chain_ok);
    end
  end

`endif

`ifdef GOB_FV_COVER
`ifdef GOB_FV_COVER_RELEASE
  // Send only the watched book's events and claims, with no engine request, to shorten the search
  // A trace found here is also a trace of the proof's environment.
  always_comb begin
    assume (beat_book == watch_book_q && eng_req == '0 && !claim_req[1]
            && claim_book0 == watch_book_q);
  end

  // Note a replayed CLEAR of the watched book that has bound its queue again, and a release of
  // that queue after it
  logic                rebound_q;
  logic                released_again_q;
  logic [PARK_Q_W-1:0] rebound_queue_q;
  logic                release_again;

  assign release_again = rebound_q && (claim_release[rebound_queue_q] || clear_release[rebound_queue_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebound_q        <= 1'b0;
      released_again_q <= 1'b0;
      rebound_queue_q  <= '0;
    end else begin
      if (!rebound_q && watch_pass && pipe.s[4].replay && pipe.s[4].evt.etype == EV_CLEAR) begin
        rebound_q       <= 1'b1;
        rebound_queue_q <= pipe.s[4].park_queue;
      end
      if (release_again) begin
        released_again_q <= 1'b1;
      end
    end
  end

  // Reach that second release, and a replay of the watched book from the queue after it
  always_comb begin
    c_second_release : cover (rst_n && release_again);
    c_second_replay :
    cover (rst_n && released_again_q && watch_pass && pipe.s[4].replay
           && pipe.s[4].park_queue == rebound_queue_q);
  end

`endif
  // Reach a replay of the watched book, a CLEAR binding its queue again and a replay caught again
  always_comb begin
    c_caught : cover (rst_n && pipe.s[4].replay && pipe.s[4].parked);
    c_replayed : cover (rst_n && watch_pass && pipe.s[4].replay);
    c_rebound :
    cover (rst_n && pipe.s[3].valid && pipe.s[3].replay && pipe.s[3].evt.etype == EV_CLEAR);
  end
`endif

endmodule
