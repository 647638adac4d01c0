// Park queues and replay prefetch

module gob_hazard_park
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // CLEAR handshake in S0, the queue reserved for a CLEAR issued in this cycle, and the
    // lowest free queue for a CLEAR that waited
    input  logic                clear_accept,
    input  logic                clear_hold_go,
    output logic [PARK_Q_W-1:0] clear_queue,
    output logic                clear_free_any,
    output logic [PARK_Q_W-1:0] clear_free_queue,

    // S3 slot and its book
    input  logic                      s3_event,
    input  logic                      s3_replay,
    input  logic       [PARK_Q_W-1:0] s3_queue,
    input  gob_event_t                s3_evt,
    input  logic                      s3_tracked,
    input  logic       [  BOOK_W-1:0] s3_book,
    output logic                      s3_park,

    // Tracked slots in S4 to S14
    input logic [STAGES:4] later_tracked,
    input logic [BOOK_W-1:0] later_book[4:STAGES],

    // New events that may still reach S3, the beat planned next excluded
    input  logic [2:0] pending_events,
    output logic       park_room,

    // Prefetched replay entries, oldest first
    input  logic                      replay_pop,
    output logic       [         2:0] replay_count,
    output gob_event_t                replay_evt,
    output logic       [PARK_Q_W-1:0] replay_queue,
    output logic       [  BOOK_W-1:0] replay_book,
    output logic       [         1:0] replay_is_replace,

    gob_claim_if.hazard claim,
    gob_clear_if.hazard clear
);

  localparam int unsigned CLAIMANTS = 2;
  localparam int unsigned PARK_RAM_DEPTH = PARK_QUEUES * PARK_DEPTH;
  localparam int unsigned PARK_RAM_AW = PARK_Q_W + PARK_AW;
  localparam int unsigned PTR_W = PARK_AW + 1;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_W = 3;
  localparam int unsigned REPLAY_TURN = 16;
  localparam int unsigned TURN_W = $clog2(REPLAY_TURN);

  typedef enum logic [1:0] {
    Q_FREE,
    Q_RESERVED,
    Q_BOUND,
    Q_DRAIN
  } gob_queue_state_e;

  typedef logic [PTR_W-1:0] gob_park_ptr_t;

  // Queue state
  gob_queue_state_e                          state_q           [PARK_QUEUES];
  gob_queue_state_e                          state_d           [PARK_QUEUES];
  logic             [            BOOK_W-1:0] book_q            [PARK_QUEUES];
  logic             [            BOOK_W-1:0] book_d            [PARK_QUEUES];
  gob_park_ptr_t                             wr_q              [PARK_QUEUES];
  gob_park_ptr_t                             wr_d              [PARK_QUEUES];
  gob_park_ptr_t                             rd_q              [PARK_QUEUES];
  gob_park_ptr_t                             rd_d              [PARK_QUEUES];
  gob_park_ptr_t                             fetch_ptr_q       [PARK_QUEUES];
  gob_park_ptr_t                             fetch_ptr_d       [PARK_QUEUES];
  logic             [       PARK_QUEUES-1:0] free;
  logic             [       PARK_QUEUES-1:0] bound;
  logic             [       PARK_QUEUES-1:0] release_any;
  logic             [       PARK_QUEUES-1:0] equal_now;
  logic             [       PARK_QUEUES-1:0] equal_after_write;
  logic             [       PARK_QUEUES-1:0] equal_after_read;
  logic             [       PARK_QUEUES-1:0] empty_next;

  // Reservations and claims
  logic             [       PARK_QUEUES-1:0] clear_pick;
  logic             [          PARK_Q_W-1:0] clear_pick_index;
  logic                                      clear_found;
  logic                                      claim_found;
  logic                                      candidate_found;
  logic             [          PARK_Q_W-1:0] clear_queue_q;
  logic             [       PARK_QUEUES-1:0] free_for_claim;
  logic             [       PARK_QUEUES-1:0] claim_pick;
  logic             [          PARK_Q_W-1:0] claim_pick_index;
  logic             [         CLAIMANTS-1:0] claim_ok;
  logic             [         CLAIMANTS-1:0] claim_gnt;
  logic                                      claim_turn_q;
  logic                                      claim_block;
  logic             [            BOOK_W-1:0] claim_book_gnt;
  logic             [         CLAIMANTS-1:0] claim_request;
  logic             [            BOOK_W-1:0] claim_book        [  CLAIMANTS];
  logic             [       PARK_QUEUES-1:0] claim_release;

  // S3 decision
  logic             [       PARK_QUEUES-1:0] hit;
  logic                                      hit_any;
  logic             [          PARK_Q_W-1:0] hit_index;
  logic                                      caught;
  logic                                      park_write;
  logic                                      commit;
  logic                                      s3_clear;
  logic                                      new_bind;
  logic                                      new_return;
  logic                                      rebind;

  // Room and quiet
  gob_park_ptr_t                             used              [PARK_QUEUES];
  logic             [       PARK_QUEUES-1:0] room_ok;
  logic             [       PARK_QUEUES-1:0] busy;

  // Prefetch
  logic                                      active_q;
  logic             [          PARK_Q_W-1:0] active_queue_q;
  logic             [            TURN_W-1:0] turn_q;
  logic                                      active_drain;
  logic                                      unread;
  logic                                      turn_done;
  logic                                      flush;
  logic                                      fetch;
  logic             [       PARK_QUEUES-1:0] candidate;
  logic                                      candidate_any;
  logic             [          PARK_Q_W-1:0] candidate_index;
  logic             [                   1:0] fetch_valid_q;
  logic             [          PARK_Q_W-1:0] fetch_queue_q     [          2];
  logic             [           FETCH_W-1:0] in_flight;
  logic             [           FETCH_W-1:0] fetched_q;
  logic             [           FETCH_W-1:0] kept;
  gob_event_t                                fetched_evt_q     [FETCH_DEPTH];
  logic             [          PARK_Q_W-1:0] fetched_queue_q   [FETCH_DEPTH];

  // Park RAM
  logic                                      ram_we;
  logic             [       PARK_RAM_AW-1:0] ram_waddr;
  logic             [       PARK_RAM_AW-1:0] ram_raddr;
  logic             [$bits(gob_event_t)-1:0] ram_rdata;

  // Take claims only where the recentering engines are built
  if (FAR_LEVELS) begin : g_claims
    assign claim_request = claim.claim_req;
    assign claim_book    = claim.claim_book;
    assign claim_release = claim.release_queue;
  end else begin : g_no_claims
    assign claim_request = '0;
    assign claim_book    = '{default: '0};
    assign claim_release = '0;
  end

  // Classify the queues
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      free[q]        = state_q[q] == Q_FREE;
      bound[q]       = state_q[q] == Q_BOUND || state_q[q] == Q_DRAIN;
      release_any[q] = claim_release[q] || clear.release_queue[q];
    end
  end

  // Reserve the lowest free queue for a CLEAR handshake, or for a CLEAR that waited
  always_comb begin
    clear_pick_index = '0;
    clear_found      = 1'b0;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (!clear_found && free[q]) begin
        clear_pick_index = PARK_Q_W'(q);
        clear_found      = 1'b1;
      end
    end
  end

  always_comb begin
    clear_pick = '0;
    if ((clear_accept || clear_hold_go) && clear_found) begin
      clear_pick[clear_pick_index] = 1'b1;
    end
  end

  assign clear_free_any   = clear_found;
  assign clear_free_queue = clear_pick_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_queue_q <= '0;
    end else if (clear_accept) begin
      clear_queue_q <= clear_pick_index;
    end
  end

  assign clear_queue = clear_queue_q;

  // Decide the slot in S3
  // A replayed slot whose own queue was bound again keeps its place, so it is neither written
  // nor committed. Any other slot of a bound book goes to the back of that book's queue.
  always_comb begin
    hit       = '0;
    hit_index = '0;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (s3_event && s3_tracked && bound[q] && book_q[q] == s3_book) begin
        hit[q]    = 1'b1;
        hit_index = PARK_Q_W'(q);
      end
    end
    hit_any    = |hit;
    caught     = s3_event && s3_replay && state_q[s3_queue] == Q_BOUND;
    park_write = s3_event && !caught && hit_any && !(s3_replay && hit_index == s3_queue);
    commit     = s3_event && s3_replay && !caught;
    s3_clear   = s3_event && s3_evt.etype == EV_CLEAR;
    new_bind   = s3_clear && !s3_replay && s3_tracked && !park_write;
    new_return = s3_clear && !s3_replay && !new_bind;
    rebind     = s3_clear && s3_replay && s3_tracked && !caught && !park_write;
  end

  assign s3_park = caught || park_write;

  // Grant one claim a cycle, alternating, for a book with no queue
  // A claim waits while a CLEAR binds in S3, because that CLEAR's book is not compared.
  always_comb begin
    free_for_claim   = free & ~clear_pick;
    claim_pick       = '0;
    claim_pick_index = '0;
    claim_found      = 1'b0;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (!claim_found && free_for_claim[q]) begin
        claim_pick_index = PARK_Q_W'(q);
        claim_found      = 1'b1;
      end
    end
    claim_block = new_bind || !(|free_for_claim);
    for (int unsigned c = 0; c < CLAIMANTS; c++) begin
      claim_ok[c] = claim_request[c];
      for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
        if (bound[q] && book_q[q] == claim_book[c]) begin
          claim_ok[c] = 1'b0;
        end
      end
    end
    claim_gnt = '0;
    if (!claim_block) begin
      if (claim_ok[claim_turn_q]) begin
        claim_gnt[claim_turn_q] = 1'b1;
      end else if (claim_ok[!claim_turn_q]) begin
        claim_gnt[!claim_turn_q] = 1'b1;
      end
    end
    claim_book_gnt = claim_gnt[1] ? claim_book[1] : claim_book[0];
    if (|claim_gnt) begin
      claim_pick[claim_pick_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_turn_q <= 1'b0;
    end else if (|claim_gnt) begin
      claim_turn_q <= !claim_gnt[1];
    end
  end

  assign claim.claim_gnt = claim_gnt;

  for (genvar c = 0; c < CLAIMANTS; c++) begin : g_claim_queue
    assign claim.claim_queue[c] = claim_pick_index;
  end

  // Check room for every new event in flight and the next beat
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      used[q]    = wr_q[q] - rd_q[q];
      room_ok[q] = !bound[q] || (32'(used[q]) + 32'(pending_events) + 1 <= PARK_DEPTH);
    end
  end

  assign park_room = &room_ok;

  // Report a bound queue whose book has no tracked slot in S4 to S14
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      busy[q] = 1'b0;
      for (int unsigned k = 4; k <= STAGES; k++) begin
        if (later_tracked[k] && later_book[k] == book_q[q]) begin
          busy[q] = 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_quiet
    assign claim.quiet[q] = state_q[q] == Q_BOUND && !busy[q];
    assign clear.quiet[q] = state_q[q] == Q_BOUND && !busy[q];
  end

  // Pick the queue to prefetch from, in turn among the draining ones
  always_comb begin
    active_drain = active_q && state_q[active_queue_q] == Q_DRAIN;
    unread = fetch_ptr_q[active_queue_q] != wr_q[active_queue_q];
    turn_done = turn_q == TURN_W'(REPLAY_TURN - 1);
    flush = rebind && active_q && s3_queue == active_queue_q;
    in_flight = FETCH_W'(fetch_valid_q[0]) + FETCH_W'(fetch_valid_q[1]);
    fetch        = active_drain && unread && !turn_done && !flush
                && (32'(fetched_q) + 32'(in_flight) < FETCH_DEPTH);
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      candidate[q] = state_q[q] == Q_DRAIN && fetch_ptr_q[q] != wr_q[q];
    end
    candidate_any   = |candidate;
    candidate_index = active_queue_q;
    candidate_found = 1'b0;
    for (int unsigned step = 1; step <= PARK_QUEUES; step++) begin
      if (!candidate_found && candidate[active_queue_q+PARK_Q_W'(step)]) begin
        candidate_index = active_queue_q + PARK_Q_W'(step);
        candidate_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      active_queue_q <= '0;
      turn_q         <= '0;
    end else if (!active_q) begin
      active_q       <= candidate_any;
      active_queue_q <= candidate_index;
      turn_q         <= '0;
    end else if (flush || !active_drain
                 || ((!unread || turn_done) && fetched_q == 0 && in_flight == 0)) begin
      active_q <= 1'b0;
    end else if (fetch) begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // Compare the pointers for every step they can take this cycle
  // The S3 park decision arrives late, so it only selects among compares of registered pointers.
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      logic write_here;
      logic read_here;
      write_here = park_write && hit_index == PARK_Q_W'(q);
      read_here  = commit && s3_queue == PARK_Q_W'(q);
      case ({
        write_here, read_here
      })
        2'b10:   empty_next[q] = equal_after_write[q];
        2'b01:   empty_next[q] = equal_after_read[q];
        default: empty_next[q] = equal_now[q];
      endcase
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      equal_now[q]         = wr_q[q] == rd_q[q];
      equal_after_write[q] = wr_q[q] + 1'b1 == rd_q[q];
      equal_after_read[q]  = wr_q[q] == rd_q[q] + 1'b1;
    end
  end

  // Step the queues
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      state_d[q]     = state_q[q];
      book_d[q]      = book_q[q];
      wr_d[q]        = wr_q[q];
      rd_d[q]        = rd_q[q];
      fetch_ptr_d[q] = fetch_ptr_q[q];
    end

    if (park_write) begin
      wr_d[hit_index] = wr_q[hit_index] + 1'b1;
    end
    if (commit) begin
      rd_d[s3_queue] = rd_q[s3_queue] + 1'b1;
    end
    if (fetch) begin
      fetch_ptr_d[active_queue_q] = fetch_ptr_q[active_queue_q] + 1'b1;
    end
    if (rebind) begin
      fetch_ptr_d[s3_queue] = rd_d[s3_queue];
    end

    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (state_q[q] == Q_FREE) begin
        if (clear_pick[q]) begin
          state_d[q] = Q_RESERVED;
        end else if (claim_pick[q]) begin
          state_d[q] = Q_BOUND;
          book_d[q]  = claim_book_gnt;
        end
      end else if (state_q[q] == Q_RESERVED) begin
        if (new_bind && s3_queue == PARK_Q_W'(q)) begin
          state_d[q] = Q_BOUND;
          book_d[q]  = s3_book;
        end else if (new_return && s3_queue == PARK_Q_W'(q)) begin
          state_d[q] = Q_FREE;
        end
      end else if (state_q[q] == Q_BOUND) begin
        if (release_any[q]) begin
          state_d[q] = Q_DRAIN;
        end
      end else if (rebind && s3_queue == PARK_Q_W'(q)) begin
        state_d[q] = Q_BOUND;
        book_d[q]  = s3_book;
      end else if (empty_next[q]) begin
        state_d[q] = Q_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      book_q[q] <= book_d[q];
      if (!rst_n) begin
        state_q[q]     <= Q_FREE;
        wr_q[q]        <= '0;
        rd_q[q]        <= '0;
        fetch_ptr_q[q] <= '0;
      end else begin
        state_q[q]     <= state_d[q];
        wr_q[q]        <= wr_d[q];
        rd_q[q]        <= rd_d[q];
        fetch_ptr_q[q] <= fetch_ptr_d[q];
      end
    end
  end

  // Write the parked event and read ahead of the replay
  assign ram_we    = park_write;
  assign ram_waddr = {hit_index, wr_q[hit_index][PARK_AW-1:0]};
  assign ram_raddr = {active_queue_q, fetch_ptr_q[active_queue_q][PARK_AW-1:0]};

  /* verilator lint_off PINCONNECTEMPTY */
  gob_ram_1r1w #(
      .DEPTH   (PARK_RAM_DEPTH),
      .WIDTH   ($bits(gob_event_t)),
      .LANES   (1),
      .READ2   (1'b0),
      .SUBBANKS(1)
  ) u_park_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (fetch),
      .raddr (ram_raddr),
      .rdata (ram_rdata),
      .re2   (1'b0),
      .raddr2('0),
      .gnt2  (),
      .rdata2(),
      .we    (ram_we),
      .waddr (ram_waddr),
      .wdata (s3_evt),
      .wmask (1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Track the reads in flight, dropping them on a flush
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_valid_q <= '0;
    end else begin
      fetch_valid_q <= {fetch_valid_q[0], fetch};
    end
    fetch_queue_q[0] <= active_queue_q;
    fetch_queue_q[1] <= fetch_queue_q[0];
  end

  // Shift the fetched entries down on a pop and append the returning read
  assign kept = fetched_q - FETCH_W'(replay_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetched_q <= '0;
    end else begin
      fetched_q <= kept + FETCH_W'(fetch_valid_q[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < FETCH_DEPTH; i++) begin
      if (replay_pop && i < FETCH_DEPTH - 1) begin
        fetched_evt_q[i]   <= fetched_evt_q[i+1];
        fetched_queue_q[i] <= fetched_queue_q[i+1];
      end
      if (fetch_valid_q[1] && FETCH_W'(i) == kept) begin
        fetched_evt_q[i]   <= gob_event_t'(ram_rdata);
        fetched_queue_q[i] <= fetch_queue_q[1];
      end
    end
  end

  assign replay_count         = fetched_q;
  assign replay_evt           = fetched_evt_q[0];
  assign replay_queue         = fetched_queue_q[0];
  assign replay_book          = book_q[fetched_queue_q[0]];
  assign replay_is_replace[0] = fetched_evt_q[0].etype == EV_REPLACE;
  assign replay_is_replace[1] = fetched_evt_q[1].etype == EV_REPLACE;

endmodule
