// Hazard and level unit testbench

module gob_hazard_tb;
  import gob_pkg::*;

  int unsigned PHASE_SLOTS = 12000;
  localparam int unsigned WATCHDOG_CYCLES = 800000;
  localparam int unsigned COUNT_FILL = 65600;
  localparam int unsigned LOCATES = 8;
  localparam int unsigned EXTRA_LOCATES = 2;
  localparam int unsigned POOL = LOCATES + EXTRA_LOCATES;
  localparam int unsigned ORDER_IDS = 12;
  localparam int unsigned BOOKS_USED = 4;
  localparam int unsigned FLOW_BEATS = 40;
  localparam int unsigned HOT_OFFSETS = 6;
  localparam int unsigned PROGRESS_EVERY = 4000;
  localparam int unsigned RESERVE_SPAN = 16;

  typedef logic [BOOK_W+RING_W:0] level_key_t;

  // Park queue model
  typedef enum {
    MQ_FREE,
    MQ_RESERVED,
    MQ_BOUND,
    MQ_DRAIN
  } queue_state_e;

  // Order-table stand-in result
  typedef struct packed {
    gob_exc_e            exc;
    logic                ord_hit;
    gob_ord_loc_t        ord_loc;
    logic                repl_ok;
    logic                lvl_valid;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    logic                lvl_add;
    logic [QTY_W-1:0]    lvl_qty;
    logic                lvl_cnt;
  } ord_result_t;

  // Refill request waiting for its data
  typedef struct {
    logic                 granted;
    logic [LVL_ROW_W-1:0] row;
  } refill_expect_t;

  logic clk;
  logic rst_n;
  logic init_done;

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

  gob_hazard u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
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

  gob_win_if win_bus ();
  gob_far_if far_bus ();
  gob_lvleng_if lvleng_bus ();

  // Keep every level in the level store
  assign win_bus.rd_level = 1'b1;
  assign win_bus.rd_far   = 1'b0;
  assign win_bus.in_far   = 1'b0;
  assign win_bus.pick_far = 1'b0;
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
      .init_done(init_done)
  );

  // Engine, claim and release owners
  int unsigned              engine_percent;
  int unsigned              claim_percent;
  int unsigned              release_delay;
  logic                     hold_release;
  logic        [BOOK_W-1:0] claim_books    [4];
  logic                     force_claim;
  logic        [BOOK_W-1:0] force_book;
  int unsigned              claims_granted;
  int unsigned              claim_releases;
  int unsigned              clear_releases;

  gob_hazard_owners u_owners (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .eng           (eng_bus.engine),
      .claim         (claim_bus.engine),
      .clear         (clear_bus.snap),
      .pipe          (pipe.unit),
      .engine_percent(engine_percent),
      .claim_percent (claim_percent),
      .release_delay (release_delay),
      .hold_release  (hold_release),
      .claim_books   (claim_books),
      .force_claim   (force_claim),
      .force_book    (force_book),
      .claims_granted(claims_granted),
      .claim_releases(claim_releases),
      .clear_releases(clear_releases)
  );

  // Stimulus tables
  logic           [  LOCATE_W-1:0]                 locate_pool     [       POOL];
  logic           [    BOOK_W-1:0]                 locate_book     [       POOL];
  logic                                            locate_tracked  [       POOL];
  logic           [ ORDER_IDS-1:0][ORDER_ID_W-1:0] order_pool;
  logic           [    RING_W-1:0]                 hot_offsets     [HOT_OFFSETS];

  // Reference state
  gob_slot_t                                       model           [   1:STAGES];
  logic                                            predicted;
  queue_state_e                                    mq_state        [PARK_QUEUES];
  logic           [    BOOK_W-1:0]                 mq_book         [PARK_QUEUES];
  gob_event_t                                      mq_entries      [PARK_QUEUES] [$];
  int unsigned                                     mq_issued       [PARK_QUEUES];
  gob_event_t                                      directed        [          $];
  gob_level_t                                      level_store     [level_key_t];
  refill_expect_t                                  refill_expect   [          2];

  // Ingress stand-in
  logic                                            s_tvalid;
  logic                                            s_tready;
  gob_event_t                                      s_beat;
  logic                                            handshake;
  int unsigned                                     offer_percent;
  int unsigned                                     hot_percent;
  logic                                            fill_level;

  // Refill stand-in
  logic                                            refill_req;
  logic                                            refill_side;
  logic           [    BOOK_W-1:0]                 refill_book;
  logic           [LVL_RROW_W-1:0]                 refill_rrow;
  logic                                            readback;
  int unsigned                                     readback_index;

  // Counters
  int unsigned                                     cycle_count;
  int unsigned                                     phase_slots;
  int unsigned                                     slots_issued;
  int unsigned                                     level_ops;
  int unsigned                                     errors;
  int unsigned                                     replace_beats;
  int unsigned                                     stall_pulses;
  int unsigned                                     ord_hits        [          4];
  int unsigned                                     lvl_hits        [          3];
  int unsigned                                     side_hits       [          3];
  int unsigned                                     overflow_count;
  int unsigned                                     count_overflows;
  int unsigned                                     refill_checked;
  int unsigned                                     refill_refused;
  int unsigned                                     refill_shared;
  int unsigned                                     init_cycles;
  logic                                            replace_last;
  logic                                            settled;
  logic                                            last_replay;
  int unsigned                                     plain_cycles;

  // Register reads that ask for a slot without RAM reads
  int unsigned                                     steal_percent;
  logic                                            steal_q;
  logic                                            steal_last;
  int unsigned                                     steals_placed;
  int unsigned                                     engine_slots;
  int unsigned                                     engine_wanted;
  int unsigned                                     replays;
  int unsigned                                     parked_new;
  int unsigned                                     caught;
  int unsigned                                     rebinds;
  int unsigned                                     split_pass;
  int unsigned                                     split_parked;
  int unsigned                                     stall_count     [          5];
  int unsigned                                     most_parked;

  // CLEAR that found no free queue, as the model holds it
  logic                                            clear_held;
  gob_event_t                                      held_clear;
  int                                              hold_pick;
  int unsigned                                     clears_waited;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Look up the stimulus tables
  function automatic int unsigned locate_index(input logic [LOCATE_W-1:0] locate);
    for (int i = 0; i < POOL; i++) begin
      if (locate_pool[i] == locate) return i;
    end
    return 0;
  endfunction

  function automatic logic [EPOCH_W-1:0] epoch_of(input logic [BOOK_W-1:0] book_index);
    return EPOCH_W'(book_index) ^ EPOCH_W'(4'h9);
  endfunction

  function automatic logic [OFFSET_W-1:0] offset_of(input logic [PRICE_W-1:0] price);
    return OFFSET_W'(price[RING_W-1:0]);
  endfunction

  function automatic level_key_t key_of(input logic [BOOK_W-1:0] book_index, input logic side,
                                        input logic [RING_W-1:0] position);
    return {book_index, side, position};
  endfunction

  function automatic gob_level_t stored(input level_key_t key);
    if (level_store.exists(key)) return level_store[key];
    return '0;
  endfunction

  // Order-table stand-in, a fixed function of the slot and of the REPLACE ahead of a REPLACE_ADD
  function automatic ord_result_t ord_for(input gob_slot_t slot, input gob_slot_t older);
    ord_result_t result;
    result = '0;
    if (!(slot.valid && slot.tracked)) return result;
    result.ord_hit      = slot.evt.flags[0];
    result.ord_loc.row  = ORD_ROW_AW'(slot.evt.order_id[15:0]);
    result.ord_loc.bank = slot.evt.order_id[17:16];
    result.side         = slot.evt.side;
    result.offset       = offset_of(slot.evt.price);
    result.lvl_qty      = slot.evt.qty;
    if (slot.kind == SLOT_REPLACE_ADD) begin
      result.lvl_valid = older.repl_ok;
      result.lvl_add   = 1'b1;
      result.lvl_cnt   = 1'b1;
      return result;
    end
    case (slot.evt.etype)
      EV_ADD: begin
        result.lvl_valid = slot.evt.flags != 3'b111;
        result.exc       = result.lvl_valid ? EXC_NONE : EXC_DUPLICATE_ADD;
        result.lvl_add   = 1'b1;
        result.lvl_cnt   = 1'b1;
      end
      EV_CANCEL, EV_EXECUTE: begin
        result.lvl_valid = slot.evt.flags[1:0] != 2'b00;
        result.exc       = result.lvl_valid ? EXC_NONE : EXC_QTY_MISMATCH;
        result.lvl_cnt   = slot.evt.flags[2];
      end
      EV_DELETE: begin
        result.lvl_valid = slot.evt.flags != 3'b111;
        result.exc       = result.lvl_valid ? EXC_NONE : EXC_UNKNOWN_ID;
        result.lvl_cnt   = 1'b1;
      end
      EV_REPLACE: begin
        result.repl_ok   = slot.evt.flags[1];
        result.lvl_valid = slot.evt.flags[1];
        result.exc       = slot.evt.flags[1] ? EXC_NONE : EXC_PRICE_RANGE;
        result.offset    = OFFSET_W'(hot_offsets[32'(slot.evt.order_id[3:0])%HOT_OFFSETS]);
        result.lvl_cnt   = 1'b1;
      end
      EV_CLEAR, EV_LIVE: begin
      end
      default: result.exc = EXC_BAD_TYPE;
    endcase
    return result;
  endfunction

  function automatic gob_slot_t with_ord(input gob_slot_t slot, input ord_result_t result);
    gob_slot_t filled;
    filled           = slot;
    filled.exc       = result.exc;
    filled.ord_hit   = result.ord_hit;
    filled.ord_loc   = result.ord_loc;
    filled.repl_ok   = result.repl_ok;
    filled.lvl_valid = result.lvl_valid;
    filled.side      = result.side;
    filled.offset    = result.offset;
    filled.lvl_add   = result.lvl_add;
    filled.lvl_qty   = result.lvl_qty;
    filled.lvl_cnt   = result.lvl_cnt;
    return filled;
  endfunction

  // Build a random beat
  function automatic gob_event_t random_beat(input gob_event_t previous);
    gob_event_t  beat;
    int unsigned pick;
    beat = '0;
    pick = $urandom_range(99);
    beat.etype    = (pick < 35) ? EV_ADD :
                    (pick < 47) ? EV_CANCEL :
                    (pick < 59) ? EV_EXECUTE :
                    (pick < 72) ? EV_DELETE :
                    (pick < 92) ? EV_REPLACE :
                    (pick < 95) ? EV_CLEAR : 4'($urandom_range(8, 15));
    beat.side = 1'($urandom_range(1));
    beat.flags = 3'($urandom_range(7));
    beat.reserved = 8'($urandom_range(255));
    beat.locate = locate_pool[$urandom_range(LOCATES-1)];
    beat.order_id = order_pool[$urandom_range(ORDER_IDS-1)];
    beat.price = ($urandom_range(3) == 0) ? PRICE_W'($urandom_range(WIN_TICKS - 1)) :
        PRICE_W'(hot_offsets[$urandom_range(HOT_OFFSETS-1)]);
    beat.qty = ($urandom_range(40) == 0) ? QTY_W'(32'hFFFF_FFFF - $urandom_range(1000)) :
        QTY_W'($urandom_range(1, 500));
    beat.seq = $urandom;
    beat.timestamp = {$urandom, $urandom};

    // Repeat the last level or order now and then
    if ($urandom_range(99) < hot_percent) begin
      beat.locate   = previous.locate;
      beat.side     = previous.side;
      beat.price    = previous.price;
      beat.order_id = previous.order_id;
    end

    // Pile single ADDs onto one level to reach the count limit
    if (fill_level) begin
      beat.etype  = EV_ADD;
      beat.flags  = 3'b000;
      beat.locate = locate_pool[0];
      beat.side   = SIDE_ASK;
      beat.price  = PRICE_W'(hot_offsets[3]);
      beat.qty    = QTY_W'(1);
    end
    return beat;
  endfunction

  // Drive the book result for the slot in S3
  // A REPLACE_ADD gets a wrong book on purpose, because the hazard unit must copy its REPLACE.
  // A replay takes the book that its slot carries, as the ingress unit gives it.
  always_comb begin
    automatic int unsigned index = locate_index(pipe.s[3].evt.locate);
    book_bus.offset   = '0;
    book_bus.price_ok = 1'b1;
    book_bus.base     = '0;
    if (pipe.s[3].kind == SLOT_EVENT && pipe.s[3].replay) begin
      book_bus.tracked    = pipe.s[3].tracked;
      book_bus.book       = pipe.s[3].book;
      book_bus.gap        = pipe.s[3].evt.seq[0];
      bookst_bus.epoch_s3 = epoch_of(pipe.s[3].book);
    end else if (pipe.s[3].kind == SLOT_REPLACE_ADD) begin
      book_bus.tracked    = !locate_tracked[index];
      book_bus.book       = ~locate_book[index];
      book_bus.gap        = 1'b1;
      bookst_bus.epoch_s3 = ~epoch_of(locate_book[index]);
    end else begin
      book_bus.tracked    = locate_tracked[index];
      book_bus.book       = locate_book[index];
      book_bus.gap        = pipe.s[3].evt.seq[0];
      bookst_bus.epoch_s3 = epoch_of(locate_book[index]);
    end
    bookst_bus.state_s12         = ST_LIVE;
    bookst_bus.state_changed_s12 = 1'b0;
    bookst_bus.sweep_epoch       = '0;
  end

  // Drive the order result for the slot in S5
  always_comb begin
    automatic ord_result_t result = ord_for(pipe.s[5], pipe.s[6]);
    ord_bus.exc       = result.exc;
    ord_bus.ord_hit   = result.ord_hit;
    ord_bus.ord_loc   = result.ord_loc;
    ord_bus.repl_ok   = result.repl_ok;
    ord_bus.lvl_valid = result.lvl_valid;
    ord_bus.side      = result.side;
    ord_bus.offset    = result.offset;
    ord_bus.lvl_add   = result.lvl_add;
    ord_bus.lvl_qty   = result.lvl_qty;
    ord_bus.lvl_cnt   = result.lvl_cnt;
  end

  // Take beats as the issue plan allows
  assign handshake              = s_tvalid && s_tready;
  assign evt_bus.beat_accept    = handshake;
  assign evt_bus.replace_accept = handshake && s_beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept   = handshake && s_beat.etype == EV_CLEAR;
  assign evt_bus.held_not_clear = s_tvalid && !s_tready && s_beat.etype != EV_CLEAR;
  assign evt_bus.steal          = steal_q;

  // Ask for a slot now and then and hold the request until the plan places it, as the ingress
  // unit does for a refused register read
  always @(posedge clk) begin
    if (!rst_n) begin
      steal_q <= 1'b0;
    end else if (evt_bus.steal_placed) begin
      steal_q <= 1'b0;
    end else if (!steal_q && init_done && $urandom_range(99) < steal_percent) begin
      steal_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_tready      <= 1'b0;
      evt_bus.valid <= 1'b0;
    end else begin
      s_tready      <= evt_bus.accept_next;
      evt_bus.valid <= handshake;
    end
    if (handshake) begin
      evt_bus.evt <= s_beat;
    end
    if (!s_tvalid || handshake) begin
      if (directed.size() > 0) begin
        s_tvalid <= 1'b1;
        s_beat   <= directed.pop_front();
      end else begin
        s_tvalid <= $urandom_range(99) < offer_percent;
        s_beat   <= random_beat(s_beat);
      end
    end
  end

  // Ask for refill rows, often on the row that the next S8 slot reads
  always @(posedge clk) begin
    refill_req  <= 1'b0;
    refill_side <= 1'($urandom_range(1));
    refill_book <= locate_book[$urandom_range(LOCATES-1)];
    refill_rrow <= LVL_RROW_W'($urandom_range(LVL_ROWS_PER_WIN - 1));
    if (readback) begin
      refill_req  <= readback_index < 2 * LVL_ROWS;
      refill_side <= 1'(readback_index / LVL_ROWS);
      refill_book <= BOOK_W'(readback_index % NUM_BOOKS);
      refill_rrow <= LVL_RROW_W'((readback_index % LVL_ROWS) / NUM_BOOKS);
    end else if (rst_n && init_done && $urandom_range(1) == 1) begin
      refill_req <= 1'b1;
      if ($urandom_range(1) == 1) begin
        refill_side <= pipe.s[7].side;
        refill_rrow <= pipe.s[7].offset[RING_W-1:LVL_SLOT_W];
        if ($urandom_range(1) == 1) begin
          refill_book <= pipe.s[7].book;
        end
      end
    end
  end

  assign refill_bus.req  = refill_req;
  assign refill_bus.side = refill_side;
  assign refill_bus.book = refill_book;
  assign refill_bus.rrow = refill_rrow;

  // Compare one DUT slot with the model
  task automatic check_slot(input int k, input gob_slot_t dut, input gob_slot_t expected);
    logic bad;
    bad = dut.valid !== expected.valid;
    if (expected.valid) begin
      bad |= dut.kind !== expected.kind || dut.evt !== expected.evt
          || dut.replay !== expected.replay || dut.park_queue !== expected.park_queue;
      if (expected.kind == SLOT_ENGINE) begin
        bad |= dut.engine !== expected.engine || dut.eng !== expected.eng;
      end
      if (k >= 4) begin
        bad |= dut.tracked !== expected.tracked || dut.book !== expected.book
            || dut.gap !== expected.gap || dut.epoch !== expected.epoch
            || dut.parked !== expected.parked;
      end
      if (k >= 6) begin
        bad |= dut.exc !== expected.exc || dut.ord_hit !== expected.ord_hit
            || dut.ord_loc !== expected.ord_loc || dut.repl_ok !== expected.repl_ok
            || dut.lvl_valid !== expected.lvl_valid || dut.side !== expected.side
            || dut.offset !== expected.offset || dut.lvl_add !== expected.lvl_add
            || dut.lvl_qty !== expected.lvl_qty || dut.lvl_cnt !== expected.lvl_cnt;
      end
      if (k >= 12) begin
        bad |= dut.lvl_overflow !== expected.lvl_overflow;
      end
    end
    if (bad) begin
      errors++;
      $error("[hazard_tb] cycle %0d: s[%0d] is %p, expected %p", cycle_count, k, dut, expected);
    end
  endtask

  // Compare a select with its expected value
  task automatic check_select(input string name, input logic [3:0] dut, input logic [3:0] expected);
    if (dut !== expected) begin
      errors++;
      $error("[hazard_tb] cycle %0d: %s is %b, expected %b", cycle_count, name, dut, expected);
    end
  endtask

  // Find the bound queue of a book, or -1
  function automatic int bound_queue(input logic [BOOK_W-1:0] book_index);
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if ((mq_state[q] == MQ_BOUND || mq_state[q] == MQ_DRAIN) && mq_book[q] == book_index)
        return q;
    end
    return -1;
  endfunction

  function automatic int lowest_free();
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if (mq_state[q] == MQ_FREE) return q;
    end
    return -1;
  endfunction

  function automatic logic all_free();
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if (mq_state[q] != MQ_FREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("[hazard_tb] cycle %0d: %s", cycle_count, message);
  endtask

  // Check an issue slot that no beat or REPLACE predicted, then take it into the model
  task automatic check_free_issue();
    gob_slot_t dut;
    int q;
    dut = pipe.s[1];
    if (dut.valid && dut.kind == SLOT_ENGINE) begin
      if (!$onehot(
              eng_bus.gnt
          ) || !eng_bus.gnt[dut.engine] || !eng_bus.req[dut.engine] ||
              dut.eng !== eng_bus.cmd[dut.engine]) begin
        fail($sformatf(
             "engine slot %p without its grant %b of request %b", dut, eng_bus.gnt, eng_bus.req));
      end
      engine_slots++;
      last_replay = 1'b0;
    end else if (dut.valid && dut.kind == SLOT_EVENT && dut.replay) begin
      q = int'(dut.park_queue);
      if (mq_state[q] != MQ_DRAIN || mq_issued[q] >= mq_entries[q].size()) begin
        fail($sformatf(
             "replay from queue %0d in state %s with %0d of %0d issued",
             q,
             mq_state[q].name(),
             mq_issued[q],
             mq_entries[q].size()
             ));
      end else if (dut.evt !== mq_entries[q][mq_issued[q]]) begin
        fail($sformatf(
             "replay %p from queue %0d, expected %p", dut.evt, q, mq_entries[q][mq_issued[q]]));
      end
      if (last_replay) fail("two replay slots without a slot for input between them");
      mq_issued[q]++;
      replays++;
      last_replay = 1'b1;
    end else if (dut.valid && dut.kind == SLOT_EVENT && clear_held) begin
      hold_pick = lowest_free();
      if (dut.evt !== held_clear) begin
        fail($sformatf("slot %p issued while CLEAR %p waits", dut.evt, held_clear));
      end else if (hold_pick < 0 || int'(dut.park_queue) != hold_pick) begin
        fail($sformatf(
             "waiting CLEAR issued with queue %0d, lowest free %0d", dut.park_queue, hold_pick));
      end
      clear_held = 1'b0;
      clears_waited++;
      last_replay = 1'b0;
    end else if (dut.valid) begin
      fail($sformatf("slot %p issued with no beat, REPLACE or grant", dut));
    end else if (|eng_bus.req) begin
      fail($sformatf("idle slot while engines %b request", eng_bus.req));
    end else begin
      last_replay = 1'b0;
    end
    if (dut.kind != SLOT_ENGINE && eng_bus.gnt != '0) begin
      fail($sformatf("grant %b without an engine slot", eng_bus.gnt));
    end
    model[1] = dut;
    if (!dut.valid) model[1] = '0;
  endtask

  // Check the quiet flags against the model pipeline
  task automatic check_quiet();
    logic expected;
    for (int q = 0; q < PARK_QUEUES; q++) begin
      expected = mq_state[q] == MQ_BOUND;
      for (int k = 4; k <= STAGES; k++) begin
        if (model[k].valid && model[k].tracked && model[k].book == mq_book[q]) expected = 1'b0;
      end
      if (claim_bus.quiet[q] !== expected || clear_bus.quiet[q] !== expected) begin
        fail($sformatf(
             "quiet[%0d] is %b and %b, expected %b",
             q,
             claim_bus.quiet[q],
             clear_bus.quiet[q],
             expected
             ));
      end
    end
  endtask

  // Check each cycle of low tready against the stall pulses
  task automatic check_stalls();
    logic [4:0] pulses;
    pulses = {
      stat_bus.stall_clear_wait,
      stat_bus.stall_park_full,
      stat_bus.stall_replay,
      stat_bus.stall_engine,
      stat_bus.stall_replace
    };
    for (int i = 0; i < 5; i++) stall_count[i] += pulses[i];
    if (settled && (s_tready ? pulses != '0 : !steal_last && !$onehot(pulses))) begin
      fail($sformatf("tready %b with stall pulses %b", s_tready, pulses));
    end

    // Count a slot left for a register read only as a park or CLEAR wait
    if (settled && steal_last && (!$onehot0(pulses) || pulses[2:0] != '0)) begin
      fail($sformatf("stall pulses %b after a slot left for a register read", pulses));
    end
    if (pulses[0] !== replace_last) begin
      fail($sformatf("stall_replace is %b after a REPLACE beat %b", pulses[0], replace_last));
    end

    // Without engines or bound queues the input waits only for REPLACEs
    if (plain_cycles >= 2 * RESERVE_SPAN && !steal_last && s_tready !== !replace_last) begin
      fail($sformatf("tready %b with no engine or queue in use", s_tready));
    end
  endtask

  // Decide the slot in S3 and fill the book group of S4, as the model sees it
  task automatic model_s3(output gob_slot_t resolved, output int bind_queue,
                          output logic [PARK_QUEUES-1:0] rebound,
                          output logic [PARK_QUEUES-1:0] returned);
    gob_slot_t slot;
    int index, src, hit;
    logic tracked, parked;
    logic [BOOK_W-1:0] book_index;
    slot            = model[3];
    resolved        = slot;
    bind_queue      = -1;
    rebound         = '0;
    returned        = '0;
    parked          = 1'b0;
    resolved.parked = 1'b0;
    resolved.gap    = 1'b0;
    if (slot.kind == SLOT_REPLACE_ADD) begin
      resolved.tracked = model[4].tracked;
      resolved.book    = model[4].book;
      resolved.epoch   = model[4].epoch;
      parked           = model[4].parked;
      if (slot.valid && model[4].tracked && bound_queue(model[4].book) >= 0) begin
        if (parked) split_parked++;
        else split_pass++;
      end
    end else if (slot.kind == SLOT_ENGINE) begin
      resolved.tracked = 1'b0;
      resolved.book    = slot.eng.book;
      resolved.epoch   = '0;
    end else begin
      index      = locate_index(slot.evt.locate);
      tracked    = locate_tracked[index];
      book_index = locate_book[index];
      if (slot.replay) begin
        tracked    = 1'b1;
        book_index = mq_book[slot.park_queue];
      end
      resolved.tracked = tracked;
      resolved.book    = book_index;
      resolved.epoch   = epoch_of(book_index);
      resolved.gap     = slot.evt.seq[0];
      if (slot.valid) begin
        src = int'(slot.park_queue);
        hit = tracked ? bound_queue(book_index) : -1;
        if (slot.replay && mq_state[src] == MQ_BOUND) begin
          parked = 1'b1;
          caught++;
        end else begin
          if (hit >= 0 && !(slot.replay && hit == src)) begin
            parked = 1'b1;
            if (mq_entries[hit].size() >= PARK_DEPTH) fail($sformatf("queue %0d overflows", hit));
            mq_entries[hit].push_back(slot.evt);
            if (!slot.replay) parked_new++;
            if (mq_entries[hit].size() > most_parked) most_parked = mq_entries[hit].size();
          end
          if (slot.replay) begin
            if (mq_entries[src].size() == 0 || mq_issued[src] == 0) begin
              fail($sformatf("replay of queue %0d passed S3 without an issued entry", src));
            end else begin
              void'(mq_entries[src].pop_front());
              mq_issued[src]--;
            end
          end
        end
        if (slot.evt.etype == EV_CLEAR) begin
          if (!slot.replay) begin
            if (mq_state[src] != MQ_RESERVED) begin
              fail($sformatf("CLEAR carries queue %0d in state %s", src, mq_state[src].name()));
            end
            if (tracked && !parked) bind_queue = src;
            else returned[src] = 1'b1;
          end else if (tracked && !parked) begin
            rebound[src]   = 1'b1;
            mq_issued[src] = 0;
            rebinds++;
          end
        end
      end
    end
    resolved.parked = parked;
    resolved.valid  = slot.valid && !parked;
  endtask

  // Step the queue states as the design registers them
  task automatic model_queues(
      input int clear_pick, input int bind_queue, input logic [PARK_QUEUES-1:0] rebound,
      input logic [PARK_QUEUES-1:0] returned, input logic [BOOK_W-1:0] bind_book);
    queue_state_e state_next[PARK_QUEUES];
    int granted;
    granted = -1;

    // Check the claim grant
    for (int c = 0; c < 2; c++) begin
      if (claim_bus.claim_gnt[c]) begin
        if (granted >= 0) fail("two claims granted in one cycle");
        if (!claim_bus.claim_req[c]) fail($sformatf("claim %0d granted without a request", c));
        if (bound_queue(claim_bus.claim_book[c]) >= 0) begin
          fail($sformatf("claim of book %0d granted while it is bound", claim_bus.claim_book[c]));
        end
        granted = int'(claim_bus.claim_queue[c]);
        if (mq_state[granted] != MQ_FREE || granted == clear_pick) begin
          fail($sformatf("claim granted queue %0d in state %s", granted, mq_state[granted].name()));
        end
      end
    end

    for (int q = 0; q < PARK_QUEUES; q++) begin
      state_next[q] = mq_state[q];
      case (mq_state[q])
        MQ_FREE: begin
          if (q == clear_pick) begin
            state_next[q] = MQ_RESERVED;
          end else if (q == granted) begin
            state_next[q] = MQ_BOUND;
            mq_book[q]    = claim_bus.claim_book[claim_bus.claim_gnt[1]];
          end
        end
        MQ_RESERVED: begin
          if (q == bind_queue) begin
            state_next[q] = MQ_BOUND;
            mq_book[q]    = bind_book;
          end else if (returned[q]) begin
            state_next[q] = MQ_FREE;
          end
        end
        MQ_BOUND: begin
          if (claim_bus.release_queue[q] || clear_bus.release_queue[q]) state_next[q] = MQ_DRAIN;
        end
        default: begin
          if (rebound[q]) state_next[q] = MQ_BOUND;
          else if (mq_entries[q].size() == 0) state_next[q] = MQ_FREE;
        end
      endcase
      if ((claim_bus.release_queue[q] || clear_bus.release_queue[q]) && mq_state[q] != MQ_BOUND)
      begin
        fail($sformatf("queue %0d released in state %s", q, mq_state[q].name()));
      end
    end
    for (int q = 0; q < PARK_QUEUES; q++) mq_state[q] = state_next[q];
  endtask

  // Check one cycle against the model and advance the model
  always @(negedge clk) begin
    automatic logic [3:0] ord_expected = '0;
    automatic logic [3:0] lvl_expected = '0;
    automatic logic [3:0] side_expected = '0;
    automatic gob_slot_t next_model[1:STAGES];
    automatic gob_slot_t subject;
    automatic gob_level_t old_value;
    automatic gob_level_t new_value;
    automatic logic overflow = 1'b0;
    automatic logic [LVL_ROW_W-1:0] row;
    automatic logic main_read;
    automatic logic expect_gnt;
    automatic longint sum;
    automatic gob_slot_t resolved;
    automatic int bind_queue;
    automatic int clear_pick;
    automatic logic [PARK_QUEUES-1:0] rebound;
    automatic logic [PARK_QUEUES-1:0] returned;

    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $fatal(1, "[hazard_tb] FAIL: watchdog after %0d cycles", cycle_count);
    end

    if (!rst_n) begin
      for (int k = 1; k <= STAGES; k++) model[k] = '0;
      level_store.delete();
      for (int k = 0; k < 2; k++) refill_expect[k].granted = 1'b0;
      init_cycles  = 0;
      replace_last = 1'b0;
      settled      = 1'b0;
      steal_last   = 1'b0;
      last_replay  = 1'b0;
      plain_cycles = 0;
      clear_held   = 1'b0;
      for (int q = 0; q < PARK_QUEUES; q++) begin
        mq_state[q] = MQ_FREE;
        mq_entries[q].delete();
        mq_issued[q] = 0;
      end
    end else if (!init_done) begin
      init_cycles++;
    end else begin
      if (init_cycles != LVL_ROWS) begin
        errors++;
        $error("[hazard_tb] init walk took %0d cycles, expected %0d", init_cycles, LVL_ROWS);
      end
      init_cycles = LVL_ROWS;

      // Check every stage, taking an engine, replay, waiting CLEAR or idle slot into the model
      hold_pick   = -1;
      if (predicted) begin
        check_slot(1, pipe.s[1], model[1]);
        if (model[1].kind == SLOT_EVENT) last_replay = 1'b0;
      end else begin
        check_free_issue();
      end
      if (predicted && eng_bus.gnt != '0)
        fail($sformatf("grant %b in a planned slot", eng_bus.gnt));
      for (int k = 2; k <= STAGES; k++) check_slot(k, pipe.s[k], model[k]);
      check_quiet();
      check_stalls();
      settled    = 1'b1;
      steal_last = evt_bus.steal_placed;
      steals_placed += evt_bus.steal_placed;
      if (|eng_bus.req) engine_wanted++;

      // Check the order select
      subject = model[4];
      for (int k = 0; k < 4; k++) begin
        ord_expected[k] = subject.valid && subject.tracked && model[5+k].valid
                       && model[5+k].tracked && model[5+k].kind == SLOT_EVENT
                       && model[5+k].book == subject.book
                       && model[5+k].evt.order_id == subject.evt.order_id;
        if (ord_expected[k]) ord_hits[k]++;
      end
      check_select("ord_fwd_sel", pipe.ord_fwd_sel, ord_expected);

      // Check the level select, newest first
      subject = model[10];
      for (int k = 0; k < 3; k++) begin
        if (subject.valid && subject.tracked && model[11+k].valid && model[11+k].tracked
            && model[11+k].lvl_valid && model[11+k].book == subject.book
            && model[11+k].side == subject.side && model[11+k].offset == subject.offset) begin
          lvl_expected[k] = 1'b1;
          lvl_hits[k]++;
          break;
        end
      end
      check_select("lvl_fwd_sel", {1'b0, pipe.lvl_fwd_sel}, lvl_expected);

      // Check the book side select
      subject = model[7];
      for (int k = 0; k < 3; k++) begin
        side_expected[k] = subject.valid && subject.tracked && model[8+k].valid
                        && model[8+k].tracked && model[8+k].lvl_valid
                        && model[8+k].book == subject.book && model[8+k].side == subject.side;
        if (side_expected[k]) side_hits[k]++;
      end
      check_select("side_older", {1'b0, pipe.side_older}, side_expected);

      // Check the refill data asked two cycles ago
      if (refill_expect[1].granted) begin
        refill_checked++;
        if (refill_bus.data !== refill_expect[1].row) begin
          errors++;
          $error("[hazard_tb] cycle %0d: refill row is %h, expected %h", cycle_count,
                 refill_bus.data, refill_expect[1].row);
        end
      end
      refill_expect[1] = refill_expect[0];

      // Expect a grant unless another row of the read sub-bank is read
      subject = model[8];
      main_read = subject.valid && subject.tracked && subject.lvl_valid
               && subject.side == refill_side
               && subject.offset[RING_W-1:LVL_SLOT_W] == refill_rrow;
      expect_gnt = refill_req && !(main_read && subject.book != refill_book);
      if (refill_req && main_read) begin
        if (subject.book == refill_book) refill_shared++;
        else refill_refused++;
      end
      if (refill_bus.gnt !== expect_gnt) begin
        errors++;
        $error("[hazard_tb] cycle %0d: refill gnt is %b, expected %b", cycle_count, refill_bus.gnt,
               expect_gnt);
      end

      // Take the row as written before this cycle
      for (int lane = 0; lane < LVL_PER_ROW; lane++) begin
        row[lane*LEVEL_W+:LEVEL_W] =
            stored(key_of(refill_book, refill_side, RING_W'(refill_rrow * LVL_PER_ROW + lane)));
      end
      refill_expect[0].granted = expect_gnt;
      refill_expect[0].row     = row;

      // Apply the level operation of the slot in S11
      subject                  = model[11];
      if (subject.valid && subject.tracked && subject.lvl_valid) begin
        level_ops++;
        old_value = stored(key_of(subject.book, subject.side, subject.offset[RING_W-1:0]));
        if (subject.lvl_add) begin
          sum = longint'(old_value.qty) + longint'(subject.lvl_qty);
          new_value.qty = (sum > 64'hFFFF_FFFF) ? '1 : QTY_W'(sum);
          overflow |= sum > 64'hFFFF_FFFF;
          sum = longint'(old_value.count) + longint'(subject.lvl_cnt);
          new_value.count = (sum > 64'hFFFF) ? '1 : CNT_W'(sum);
          overflow |= sum > 64'hFFFF;
          if (sum > 64'hFFFF) count_overflows++;
        end else begin
          new_value.qty = (old_value.qty > subject.lvl_qty) ? old_value.qty - subject.lvl_qty : '0;
          new_value.count = (old_value.count > 16'(subject.lvl_cnt)) ? old_value.count - 16'(subject.lvl_cnt)
                                                                : '0;
        end
        if (new_value.count == 0) new_value = '0;
        if (overflow) overflow_count++;
        if (level_bus.valid !== 1'b1 || level_bus.old_level !== old_value
            || level_bus.new_level !== new_value || level_bus.overflow !== overflow) begin
          errors++;
          $error("[hazard_tb] cycle %0d: level op gave %b %p %p %b, expected %p %p %b",
                 cycle_count, level_bus.valid, level_bus.old_level, level_bus.new_level,
                 level_bus.overflow, old_value, new_value, overflow);
        end
        level_store[key_of(subject.book, subject.side, subject.offset[RING_W-1:0])] = new_value;
      end else if (level_bus.valid !== 1'b0) begin
        errors++;
        $error("[hazard_tb] cycle %0d: level_if valid without an operation", cycle_count);
      end

      if (evt_bus.replace_accept) replace_beats++;
      if (stat_bus.stall_replace) stall_pulses++;
      replace_last = evt_bus.replace_accept;
      if (|eng_bus.req || !all_free()) plain_cycles = 0;
      else plain_cycles++;

      // Advance the model, reserving a queue for a CLEAR beat or for the CLEAR that waited
      next_model[1] = '0;
      predicted = 1'b1;
      clear_pick = hold_pick;
      if (handshake && clear_held) fail("a beat was taken while a CLEAR waits");
      if (handshake && model[1].valid && model[1].kind == SLOT_EVENT
          && model[1].evt.etype == EV_REPLACE) begin
        fail("a beat was taken for a REPLACE_ADD slot");
      end
      if (handshake && s_beat.etype == EV_CLEAR && lowest_free() < 0) begin
        clear_held = 1'b1;
        held_clear = s_beat;
        predicted  = 1'b0;
        slots_issued++;
        phase_slots++;
      end else if (handshake) begin
        next_model[1].valid = 1'b1;
        next_model[1].kind  = SLOT_EVENT;
        next_model[1].evt   = s_beat;
        if (s_beat.etype == EV_CLEAR) begin
          clear_pick = lowest_free();
          next_model[1].park_queue = PARK_Q_W'(clear_pick);
        end
        slots_issued++;
        phase_slots++;
      end else if (model[1].valid && model[1].kind == SLOT_EVENT
                   && model[1].evt.etype == EV_REPLACE) begin
        next_model[1].valid      = 1'b1;
        next_model[1].kind       = SLOT_REPLACE_ADD;
        next_model[1].replay     = model[1].replay;
        next_model[1].park_queue = model[1].park_queue;
        next_model[1].evt        = model[1].evt;
      end else begin
        predicted = 1'b0;
      end
      for (int k = 2; k <= STAGES; k++) next_model[k] = model[k-1];

      // Resolve the book and park at S3
      model_s3(resolved, bind_queue, rebound, returned);
      next_model[4] = resolved;
      model_queues(clear_pick, bind_queue, rebound, returned, resolved.book);

      // Resolve the order at S5 and the overflow at S11
      next_model[6] = with_ord(model[5], ord_for(model[5], model[6]));
      next_model[12].lvl_overflow = overflow;
      for (int k = 1; k <= STAGES; k++) model[k] = next_model[k];

      if (slots_issued % PROGRESS_EVERY == 0 && handshake) begin
        $display("[hazard_tb] cycle %0d: %0d slots, %0d level ops, %0d errors", cycle_count,
                 slots_issued, level_ops, errors);
      end
    end
  end

  // Stop early once the log holds enough failures
  always @(posedge clk) begin
    if (errors >= 20) begin
      $display("FAIL gob_hazard_tb: stopped after %0d errors", errors);
      $fatal(1, "[hazard_tb] FAIL: stopped after %0d errors", errors);
    end
  end

  // Wait for the walk after a reset
  task automatic reset_and_walk(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_done);
    @(posedge clk);
  endtask

  // Run random traffic for one phase
  task automatic run_phase(input string name, input int unsigned offer, input int unsigned hot);
    $display("[hazard_tb] phase %s: offer %0d%%, repeat %0d%%", name, offer, hot);
    offer_percent = offer;
    hot_percent   = hot;
    phase_slots   = 0;
    wait (phase_slots >= PHASE_SLOTS);
  endtask

  // Build a directed beat
  function automatic gob_event_t make_beat(input gob_etype_e etype, input int unsigned locate_at,
                                           input int unsigned order_at, input logic [2:0] flags);
    gob_event_t beat;
    beat          = '0;
    beat.etype    = etype;
    beat.flags    = flags;
    beat.side     = SIDE_BID;
    beat.locate   = locate_pool[locate_at];
    beat.order_id = order_pool[order_at%ORDER_IDS];
    beat.price    = PRICE_W'(hot_offsets[order_at%HOT_OFFSETS]);
    beat.qty      = QTY_W'(order_at + 1);
    beat.seq      = $urandom;
    return beat;
  endfunction

  // Stop random traffic and wait until every queue is free and the pipeline is empty
  task automatic settle();
    offer_percent  = 0;
    claim_percent  = 0;
    engine_percent = 0;
    hold_release   = 1'b0;
    do @(posedge clk); while (directed.size() > 0 || s_tvalid || !all_free());
    repeat (2 * STAGES) @(posedge clk);
  endtask

  // Claim a book on the first claimant, then drop the request after its grant
  task automatic claim_now(input logic [BOOK_W-1:0] book_index);
    int unsigned earlier;
    #1 earlier = claims_granted;
    force_book  = book_index;
    force_claim = 1'b1;
    do @(posedge clk); while (claims_granted == earlier);
    #1 force_claim = 1'b0;
  endtask

  // Wait at the start of a cycle until a beat sits in a stage
  task automatic wait_in_stage(input int k, input gob_event_t beat);
    do begin
      @(posedge clk);
      #1;
    end while (!(pipe.s[k].valid && pipe.s[k].kind == SLOT_EVENT && !pipe.s[k].replay &&
                 pipe.s[k].evt == beat));
  endtask

  // Claim a book in the cycle its ADD is in S2: the queue must hold the ADD before the CANCEL
  task automatic case_claim_order();
    gob_event_t add, cancel;
    int q;
    $display("[hazard_tb] case: claim with an ADD in S2 and its CANCEL behind it");
    settle();
    add    = make_beat(EV_ADD, 1, 2, 3'b000);
    cancel = make_beat(EV_CANCEL, 1, 2, 3'b001);
    hold_release = 1'b1;
    directed.push_back(add);
    directed.push_back(cancel);
    wait_in_stage(2, add);
    force_book  = locate_book[1];
    force_claim = 1'b1;
    @(posedge clk);
    #1 force_claim = 1'b0;
    repeat (4) @(posedge clk);
    q = bound_queue(locate_book[1]);
    if (q < 0 || mq_entries[q].size() != 2 || mq_entries[q][0] != add
        || mq_entries[q][1] != cancel) begin
      fail("the claim did not park the ADD ahead of the CANCEL");
    end
    settle();
  endtask

  // Claim a book with a REPLACE in S3 and in S2: its second slot follows the first
  task automatic case_replace_split();
    gob_event_t replace;
    int unsigned passed, held;
    $display("[hazard_tb] case: REPLACE split by a claim");
    for (int k = 3; k >= 2; k--) begin
      settle();
      passed  = split_pass;
      held    = split_parked;
      replace = make_beat(EV_REPLACE, 2, 4, 3'b010);
      directed.push_back(replace);
      wait_in_stage(k, replace);
      force_book  = locate_book[2];
      force_claim = 1'b1;
      @(posedge clk);
      #1 force_claim = 1'b0;
      repeat (4) @(posedge clk);
      if (k == 3 ? split_pass == passed : split_parked == held) begin
        fail($sformatf("the REPLACE_ADD did not follow its REPLACE claimed in S%0d", k));
      end
    end
    settle();
  endtask

  // Run three back-to-back REPLACEs beside engine and replay slots
  task automatic case_replace_burst();
    int unsigned beats, replayed;
    $display("[hazard_tb] case: three REPLACEs beside engine and replay slots");
    settle();
    hold_release = 1'b1;
    claim_now(locate_book[3]);
    for (int i = 0; i < PARK_DEPTH / 2; i++) directed.push_back(make_beat(EV_ADD, 3, i, 3'b000));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    engine_percent = 100;
    beats    = replace_beats;
    replayed = replays;
    hold_release = 1'b0;
    wait (replays > replayed);
    for (int i = 0; i < 3; i++) directed.push_back(make_beat(EV_REPLACE, 0, 6 + i, 3'b010));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    if (replace_beats != beats + 3) fail("the three REPLACEs were not all taken");
    settle();
  endtask

  // Send five CLEARs on consecutive beats, each with a snapshot ADD behind
  task automatic case_five_clears();
    int unsigned waits;
    int unsigned picks [5] = '{0, 1, 2, 3, LOCATES};
    $display("[hazard_tb] case: five CLEARs in a row");
    settle();
    waits = stall_count[4];
    release_delay = 40;
    for (int i = 0; i < 5; i++) directed.push_back(make_beat(EV_CLEAR, picks[i], 0, 3'b000));
    for (int i = 0; i < 5; i++) directed.push_back(make_beat(EV_ADD, picks[i], i, 3'b000));
    settle();
    release_delay = 8;
    if (stall_count[4] == waits) fail("the fifth CLEAR did not wait for a queue");
  endtask

  // Bind every queue, then send beats other than CLEAR, which must flow at full rate, and then
  // a CLEAR, which is taken and waits with the input held behind it until a queue is free
  task automatic case_flow_without_queue();
    int unsigned waits;
    int unsigned refused;
    $display("[hazard_tb] case: %0d beats with every queue bound, then a CLEAR", FLOW_BEATS);
    settle();
    hold_release = 1'b1;
    for (int i = 0; i < PARK_QUEUES; i++) directed.push_back(make_beat(EV_CLEAR, i, 0, 3'b000));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    if (lowest_free() >= 0) fail("a queue is still free after four CLEARs");

    // Send beats of an untracked locate, which are never parked
    waits   = stall_count[4];
    refused = 0;
    for (int i = 0; i < FLOW_BEATS; i++) begin
      directed.push_back(make_beat(EV_ADD, LOCATES - 1, i, 3'b000));
    end
    do begin
      @(negedge clk);
      if (s_tvalid && !s_tready) refused++;
    end while (directed.size() > 0 || s_tvalid);
    $display("[hazard_tb] %0d beats refused, %0d CLEAR waits counted", refused,
             stall_count[4] - waits);
    if (refused != 0) fail($sformatf("%0d beats refused with no CLEAR waiting", refused));
    if (stall_count[4] != waits) fail("a CLEAR wait was counted with no CLEAR waiting");

    // Send a CLEAR with beats behind it
    waits = stall_count[4];
    directed.push_back(make_beat(EV_CLEAR, LOCATES, 0, 3'b000));
    for (int i = 0; i < 4; i++) directed.push_back(make_beat(EV_ADD, LOCATES - 1, i, 3'b000));
    repeat (FLOW_BEATS) @(posedge clk);
    #1;
    if (!clear_held) fail("the CLEAR did not wait for a queue");
    if (directed.size() != 3 || !s_tvalid || s_tready) fail("a beat was taken behind the CLEAR");
    if (stall_count[4] < waits + FLOW_BEATS - 2) fail("the CLEAR wait was not counted");
    hold_release = 1'b0;
    settle();
    if (clear_held) fail("the CLEAR never left the input stage");
  endtask

  // Park a CLEAR behind a claim, so its replay binds the queue again and catches the ADDs after it
  task automatic case_caught_again();
    int unsigned earlier;
    $display("[hazard_tb] case: replayed CLEAR binds its queue again");
    settle();
    earlier = caught;
    hold_release = 1'b1;
    claim_now(locate_book[1]);
    directed.push_back(make_beat(EV_CLEAR, 1, 0, 3'b000));
    for (int i = 0; i < PARK_DEPTH / 2 - 1; i++)
      directed.push_back(make_beat(EV_ADD, 1, i, 3'b000));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    hold_release = 1'b0;
    settle();
    if (caught == earlier) fail("no replayed event was caught again");
  endtask

  // Fill a bound queue until the input stalls, then release it
  task automatic case_queue_full();
    int unsigned stalls;
    $display("[hazard_tb] case: %0d events for a queue of %0d", PARK_DEPTH + 8, PARK_DEPTH);
    settle();
    stalls = stall_count[3];
    hold_release = 1'b1;
    claim_now(locate_book[1]);
    for (int i = 0; i < PARK_DEPTH + 8; i++) begin
      directed.push_back(make_beat(EV_ADD, 1, i % ORDER_IDS, 3'b000));
    end
    wait (stall_count[3] > stalls + 20);
    if (!s_tvalid || s_tready) fail("a full queue did not hold the input back");
    hold_release = 1'b0;
    settle();
    if (most_parked + 5 < PARK_DEPTH) fail($sformatf("queue filled to %0d only", most_parked));
  endtask

  // Map the locate of a claimed book to another book while its events wait, so the replays
  // must keep the queue's book and the next new event must take the new one
  task automatic case_remap_in_park();
    logic        [BOOK_W-1:0] parked_book;
    int unsigned              replayed;
    $display("[hazard_tb] case: locate mapped to another book while its events are parked");
    settle();
    parked_book  = locate_book[1];
    hold_release = 1'b1;
    claim_now(parked_book);
    for (int i = 0; i < 8; i++) directed.push_back(make_beat(EV_ADD, 1, i, 3'b000));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    @(negedge clk);
    locate_book[1] = locate_book[LOCATES];
    directed.push_back(make_beat(EV_ADD, 1, 8, 3'b000));
    replayed     = replays;
    hold_release = 1'b0;
    settle();
    @(negedge clk);
    if (replays < replayed + 8)
      fail($sformatf("%0d of 8 remapped events replayed", replays - replayed));
    locate_book[1] = parked_book;
  endtask

  // Reset while a queue replays
  task automatic case_reset_in_replay();
    int unsigned replayed;
    $display("[hazard_tb] case: reset in the middle of a replay");
    settle();
    hold_release = 1'b1;
    claim_now(locate_book[2]);
    for (int i = 0; i < PARK_DEPTH / 2; i++) directed.push_back(make_beat(EV_ADD, 2, i, 3'b000));
    wait (directed.size() == 0);
    repeat (2 * STAGES) @(posedge clk);
    replayed     = replays;
    hold_release = 1'b0;
    wait (replays >= replayed + 2);
    reset_and_walk(4);
    directed.delete();
    if (!all_free()) fail("a queue is still bound after reset");
  endtask

  // Sequence the test
  initial begin
    int unsigned seed;

    // Reseed only when a seed is given, else keep the simulator's fixed seed
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("phase_slots=%d", PHASE_SLOTS));

    for (int i = 0; i < POOL; i++) begin
      locate_pool[i]    = LOCATE_W'(100 + 37 * i);
      locate_book[i]    = BOOK_W'(((i < LOCATES ? i % BOOKS_USED : i - 4) * 5 + 3) % NUM_BOOKS);
      locate_tracked[i] = i != LOCATES - 1;
    end
    for (int i = 0; i < 4; i++) claim_books[i] = locate_book[i];
    for (int i = 0; i < ORDER_IDS; i++) order_pool[i] = {$urandom, $urandom};
    order_pool[1]  = order_pool[0] ^ 64'h8000_0000_0000_0000;
    hot_offsets[0] = 0;
    hot_offsets[1] = 1;
    hot_offsets[2] = RING_W'(LVL_PER_ROW - 1);
    hot_offsets[3] = RING_W'(LVL_PER_ROW);
    hot_offsets[4] = RING_W'(2 * LVL_PER_ROW + 3);
    hot_offsets[5] = RING_W'(WIN_TICKS - 1);

    cycle_count    = 0;
    errors         = 0;
    offer_percent  = 0;
    hot_percent    = 0;
    readback       = 1'b0;
    fill_level     = 1'b0;
    s_tvalid       = 1'b0;
    s_beat         = '0;
    engine_percent = 0;
    claim_percent  = 0;
    steal_percent  = 0;
    steals_placed  = 0;
    release_delay  = 8;
    hold_release   = 1'b0;
    force_claim    = 1'b0;
    force_book     = '0;
    predicted      = 1'b0;
    $display(
        "[hazard_tb] seed %0d (0 keeps the simulator seed), %0d books, %0d-tick window, %0d levels a row",
        seed, NUM_BOOKS, WIN_TICKS, LVL_PER_ROW);

    reset_and_walk(4);
    $display("[hazard_tb] init walk done after %0d cycles", init_cycles);
    run_phase("back to back", 100, 40);
    run_phase("gaps", 60, 30);

    // Engine slots and claims under traffic
    engine_percent = 60;
    engine_slots   = 0;
    engine_wanted  = 0;
    run_phase("engines", 100, 40);
    if (engine_slots * RESERVE_SPAN < engine_wanted) begin
      fail($sformatf("engines got %0d slots in %0d cycles of requests", engine_slots, engine_wanted
           ));
    end
    claim_percent = 40;
    run_phase("claims and engines", 90, 40);
    engine_percent = 0;
    run_phase("claims", 100, 50);

    // Slots left for register reads beside claims and engines
    engine_percent = 60;
    steal_percent  = 5;
    steals_placed  = 0;
    run_phase("register reads", 100, 40);
    engine_percent = 0;
    steal_percent  = 0;
    $display("[hazard_tb] %0d slots left for register reads", steals_placed);
    if (steals_placed == 0) fail("no slot was left for a register read");

    // Directed cases of parking and replay
    case_claim_order();
    case_replace_split();
    case_replace_burst();
    case_five_clears();
    case_flow_without_queue();
    case_caught_again();
    case_remap_in_park();
    case_queue_full();
    case_reset_in_replay();
    run_phase("after the reset", 80, 40);
    settle();

    // Reset under traffic
    $display("[hazard_tb] reset under traffic");
    reset_and_walk(4);
    run_phase("hot levels", 100, 70);

    // Fill one level past the count limit
    $display("[hazard_tb] phase count limit: %0d ADDs on one level", COUNT_FILL);
    fill_level    = 1'b1;
    offer_percent = 100;
    hot_percent   = 0;
    phase_slots   = 0;
    wait (phase_slots >= COUNT_FILL);
    fill_level = 1'b0;

    // Drain and read every row back
    settle();
    $display("[hazard_tb] reading back %0d rows", 2 * LVL_ROWS);
    readback_index = 0;
    readback = 1'b1;
    repeat (2 * LVL_ROWS + 4) begin
      @(posedge clk);
      readback_index++;
    end
    readback = 1'b0;
    repeat (4) @(posedge clk);

    // Require that every case was reached
    for (int k = 0; k < 4; k++) begin
      if (ord_hits[k] == 0) begin
        errors++;
        $error("[hazard_tb] ord_fwd_sel[%0d] never set", k);
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (lvl_hits[k] == 0 || side_hits[k] == 0) begin
        errors++;
        $error("[hazard_tb] lvl_fwd_sel[%0d] or side_older[%0d] never set", k, k);
      end
    end
    if (overflow_count == 0 || count_overflows == 0 || refill_refused == 0 || refill_shared == 0)
    begin
      errors++;
      $error("[hazard_tb] overflow, count limit, refused or shared refill never seen");
    end
    if (stall_pulses == 0) begin
      errors++;
      $error("[hazard_tb] no REPLACE stall seen");
    end
    if (replays == 0 || parked_new == 0 || caught == 0 || rebinds == 0 || split_pass == 0
        || split_parked == 0 || claims_granted == 0 || engine_slots == 0 || clear_releases == 0) begin
      fail("a park or engine case was never reached");
    end
    for (int i = 1; i < 5; i++) begin
      if (stall_count[i] == 0) fail($sformatf("stall cause %0d never seen", i));
    end
    $display("[hazard_tb] %0d engine slots, %0d replays, %0d parked, %0d caught again, %0d rebinds",
             engine_slots, replays, parked_new, caught, rebinds);
    $display("[hazard_tb] %0d claims, %0d claim and %0d CLEAR releases, deepest queue %0d",
             claims_granted, claim_releases, clear_releases, most_parked);
    $display("[hazard_tb] %0d CLEARs waited for a queue in the input stage", clears_waited);
    if (clears_waited == 0) fail("no CLEAR waited for a queue");
    $display(
        "[hazard_tb] stalls: REPLACE %0d, engine %0d, replay %0d, park full %0d, CLEAR wait %0d",
        stall_count[0], stall_count[1], stall_count[2], stall_count[3], stall_count[4]);

    $display(
        "[hazard_tb] %0d slots, %0d level ops, %0d overflows (%0d on the count), %0d refills checked",
        slots_issued, level_ops, overflow_count, count_overflows, refill_checked);
    $display("[hazard_tb] ord hits %0d %0d %0d %0d, level hits %0d %0d %0d, side hits %0d %0d %0d",
             ord_hits[0], ord_hits[1], ord_hits[2], ord_hits[3], lvl_hits[0], lvl_hits[1],
             lvl_hits[2], side_hits[0], side_hits[1], side_hits[2]);
    $display("[hazard_tb] refills shared %0d, refused %0d, REPLACE beats %0d, stalls %0d",
             refill_shared, refill_refused, replace_beats, stall_pulses);
    if (errors == 0) begin
      $display("PASS gob_hazard_tb");
      $finish;
    end else begin
      $display("FAIL gob_hazard_tb: %0d errors", errors);
      $fatal(1, "[hazard_tb] FAIL: %0d errors", errors);
    end
  end

endmodule
