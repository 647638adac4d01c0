// Book state and rebuild unit test

module gob_snap_tb #(
    parameter bit FAR_LEVELS = 1'b1
);
  import gob_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned RANDOM_CYCLES = 30_000;
  localparam int unsigned BUDGET = 15;
  localparam int unsigned DRAIN_CYCLES = 12;
  localparam int unsigned ADVANCE_WITHIN = 8;
  localparam int unsigned ISSUE_TO_S11 = 10;
  localparam int unsigned NO_QUEUE = PARK_QUEUES;

  logic clk;
  logic rst_n;

  gob_pipe_if pipe ();
  gob_book_if book ();
  gob_bookst_if bookst ();
  gob_bookctl_if bookctl ();
  gob_clear_if clear ();
  gob_eng_if eng ();

  gob_snap #(
      .FAR_LEVELS(FAR_LEVELS)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe   (pipe.unit),
      .book   (book.reader),
      .bookst (bookst.snap),
      .bookctl(bookctl.snap),
      .clear  (clear.snap),
      .eng    (eng.engine)
  );

  int unsigned errors;
  longint      cycle;

  // Park-queue stand-in: a CLEAR takes a queue at issue and the book's slots wait until release
  int unsigned queue_book      [PARK_QUEUES];
  bit          queue_busy      [PARK_QUEUES];
  bit          queue_bound     [PARK_QUEUES];
  longint      queue_quiet_at  [PARK_QUEUES];
  bit          queue_quiet_seen[PARK_QUEUES];
  bit          queue_advanced  [PARK_QUEUES];
  bit          queue_started   [PARK_QUEUES];
  int unsigned queue_rows      [PARK_QUEUES];
  longint      queue_last_gnt  [PARK_QUEUES];
  int unsigned queue_waited    [PARK_QUEUES];
  int unsigned book_queue      [  NUM_BOOKS];
  bit          hold_quiet;
  int unsigned grant_percent;

  // Reference book states and epochs
  gob_state_e  model_state     [  NUM_BOOKS];
  bit          model_flag      [  NUM_BOOKS];
  int unsigned model_epoch     [  NUM_BOOKS];
  longint      model_changes   [  NUM_BOOKS] [$];

  // Reference sweep passes: a boundary falls once each sweeper has ended a pass that began at
  // or after the previous boundary
  longint      boundary_last;
  longint      boundary_prev;
  longint      ord_pass_start;
  longint      far_pass_start;
  bit          ord_qualified;
  bit          far_qualified;

  // Slots waiting to issue, granted engine slots on their way to S11, and stimulus of the
  // current cycle
  gob_slot_t   script          [          $];
  gob_slot_t   eng_slots       [          $];
  longint      eng_due         [          $];
  bit          random_on;
  int unsigned random_books;
  bit          pulse_ord;
  bit          pulse_far;
  bit          rc_pulse;
  int unsigned rc_book_now;

  // Register request stand-in
  bit          ctl_want;
  bit          ctl_mark;
  int unsigned ctl_book;
  bit          ctl_done;
  bit          ctl_hold;
  gob_state_e  ctl_seen_state;
  bit          ctl_seen_flag;
  int unsigned ctl_seen_epoch;

  // Tallies
  int unsigned clears_bound;
  int unsigned releases;
  int unsigned most_bound;
  int unsigned lives_stale;
  int unsigned lives_live;
  int unsigned epoch_waits;
  int unsigned wraps;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle == WATCHDOG_CYCLES) $fatal(1, "FAIL gob_snap_tb: watchdog after %0d cycles", cycle);
    end
  end

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $error("%s (cycle %0d)", what, cycle);
  endfunction

  // Epoch changes of a book from a given cycle on
  function automatic int unsigned changes_since(input int unsigned book_index, input longint from);
    int unsigned total;
    total = 0;
    for (int index = 0; index < model_changes[book_index].size(); index++) begin
      if (model_changes[book_index][index] >= from) total++;
    end
    return total;
  endfunction

  function automatic bit budget_allows(input int unsigned book_index);
    return changes_since(book_index, boundary_prev) < BUDGET;
  endfunction

  // Return the stand-in and the reference to their reset state
  function automatic void model_reset();
    for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
      queue_busy[queue]       = 1'b0;
      queue_bound[queue]      = 1'b0;
      queue_quiet_seen[queue] = 1'b0;
      queue_advanced[queue]   = 1'b0;
      queue_started[queue]    = 1'b0;
      queue_rows[queue]       = 0;
      queue_waited[queue]     = 0;
    end
    for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
      book_queue[index]  = NO_QUEUE;
      model_state[index] = ST_LIVE;
      model_flag[index]  = 1'b0;
      model_epoch[index] = 0;
      model_changes[index].delete();
    end
    boundary_last  = cycle;
    boundary_prev  = cycle;
    ord_pass_start = cycle;
    far_pass_start = cycle;
    ord_qualified  = 1'b0;
    far_qualified  = 1'b0;
    script.delete();
    eng_slots.delete();
    eng_due.delete();
  endfunction

  // Slot builders
  function automatic gob_slot_t event_slot(input int unsigned book_index,
                                           input gob_etype_e etype = EV_ADD,
                                           input gob_exc_e exc = EXC_NONE);
    gob_slot_t slot;
    slot           = '0;
    slot.valid     = 1'b1;
    slot.kind      = SLOT_EVENT;
    slot.tracked   = 1'b1;
    slot.book      = BOOK_W'(book_index);
    slot.evt.etype = etype;
    slot.exc       = exc;
    return slot;
  endfunction

  function automatic int unsigned free_queue();
    for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
      if (!queue_busy[queue]) return queue;
    end
    return NO_QUEUE;
  endfunction

  // A random slot of an unbound book, or a bubble
  function automatic gob_slot_t random_slot();
    gob_slot_t   slot;
    int unsigned book_index;
    int unsigned pick;
    slot       = '0;
    book_index = $urandom_range(0, random_books - 1);
    if (book_queue[book_index] != NO_QUEUE || $urandom_range(0, 4) == 0) begin
      slot.valid = $urandom_range(0, 1);
      slot.kind = SLOT_ENGINE;
      slot.engine = ($urandom_range(0, 2) == 0) ? ENG_FAR_PULL :
          gob_engine_e'($urandom_range(0, 1));
      slot.book = BOOK_W'($urandom);
      slot.eng.book = slot.book;
      slot.eng.side_zero = $urandom_range(0, 1);
      return slot;
    end
    pick = $urandom_range(0, 199);
    if (pick < 3) begin
      slot = event_slot(book_index, EV_CLEAR);
    end else if (pick < 9) begin
      slot = event_slot(book_index, EV_LIVE);
    end else begin
      slot = event_slot(book_index, gob_etype_e'($urandom_range(1, 5)));
      slot.kind = ($urandom_range(0, 7) == 0) ? SLOT_REPLACE_ADD : SLOT_EVENT;
      slot.exc = ($urandom_range(0, 59) == 0) ? EXC_PRICE_RANGE : gob_exc_e'($urandom_range(0, 3));
      slot.lvl_overflow = ($urandom_range(0, 149) == 0);
      slot.far_full = ($urandom_range(0, 149) == 0);
      slot.tracked = ($urandom_range(0, 15) != 0);
    end
    return slot;
  endfunction

  // Next slot for S11: the script first, held while its book is bound
  function automatic gob_slot_t next_slot();
    gob_slot_t   slot;
    int unsigned queue;
    slot = '0;
    if (script.size() != 0) begin
      if (script[0].valid && script[0].tracked && book_queue[script[0].book] != NO_QUEUE) begin
        return slot;
      end
      if (script[0].evt.etype == EV_CLEAR && script[0].kind == SLOT_EVENT
          && free_queue() == NO_QUEUE) begin
        return slot;
      end
      slot = script.pop_front();
    end else if (random_on) begin
      slot = random_slot();
    end
    if (slot.valid && slot.tracked && slot.kind == SLOT_EVENT && slot.evt.etype == EV_CLEAR) begin
      queue = free_queue();
      if (queue == NO_QUEUE) return '0;
      slot.park_queue         = PARK_Q_W'(queue);
      queue_busy[queue]       = 1'b1;
      queue_book[queue]       = slot.book;
      book_queue[slot.book]   = queue;
      queue_bound[queue]      = 1'b0;
      queue_quiet_seen[queue] = 1'b0;
      queue_advanced[queue]   = 1'b0;
      queue_started[queue]    = 1'b0;
      queue_rows[queue]       = 0;
      queue_waited[queue]     = 0;
    end
    return slot;
  endfunction

  // Expected effect of the S12 slot on its book
  // A CLEAR leaves its book as it is. The first engine slot of its rebuild applies it: BUILDING,
  // flag 0 and the epoch advance, which must fit the budget of the current and previous pass.
  task automatic model_slot(input gob_slot_t slot);
    bit          act;
    bit          apply;
    bit          cause;
    gob_state_e  prior;
    gob_state_e  after;
    bit          flag;
    int unsigned book_index;
    book_index = slot.book;
    act = slot.valid && slot.tracked && !slot.parked
       && (slot.kind == SLOT_EVENT || slot.kind == SLOT_REPLACE_ADD);
    apply = slot.valid && slot.kind == SLOT_ENGINE && slot.engine == ENG_SNAP && slot.eng.side_zero;
    prior = model_state[book_index];
    after = prior;
    flag = model_flag[book_index];
    cause = slot.exc == EXC_PRICE_RANGE || slot.lvl_overflow || slot.far_full;
    if (apply) begin
      after = ST_BUILDING;
      flag  = 1'b0;
    end else if (act) begin
      if (slot.kind == SLOT_EVENT && slot.evt.etype == EV_CLEAR) begin
        after = prior;
      end else if (slot.kind == SLOT_EVENT && slot.evt.etype == EV_LIVE) begin
        if (prior == ST_BUILDING) begin
          after = flag ? ST_STALE : ST_LIVE;
          if (flag) lives_stale++;
          else lives_live++;
          flag = 1'b0;
        end
      end else if (cause) begin
        if (prior == ST_BUILDING) flag = 1'b1;
        else after = ST_STALE;
      end
    end
    if (bookst.state_s12 !== after) begin
      fail($sformatf("book %0d state_s12 %0d, expected %0d", book_index, bookst.state_s12, after));
    end
    if (bookst.quiet_s12 !== (after == ST_BUILDING
                              || (act && slot.kind == SLOT_EVENT && slot.evt.etype == EV_CLEAR))) begin
      fail($sformatf("book %0d quiet_s12 %0b", book_index, bookst.quiet_s12));
    end
    if (bookst.state_changed_s12 !== (act && after != prior && after != ST_BUILDING)) begin
      fail($sformatf("book %0d state_changed_s12 %0b", book_index, bookst.state_changed_s12));
    end
    if (act || apply) begin
      model_state[book_index] = after;
      model_flag[book_index]  = flag;
    end
    if (apply) model_apply(book_index);
  endtask

  // Advance the reference epoch where a CLEAR is applied
  function automatic void model_apply(input int unsigned book_index);
    int unsigned queue;
    queue = book_queue[book_index];
    if (queue == NO_QUEUE || !queue_quiet_seen[queue] || queue_advanced[queue]) begin
      fail($sformatf("book %0d applied outside its rebuild", book_index));
    end else if (changes_since(book_index, boundary_prev) >= BUDGET) begin
      fail($sformatf(
           "book %0d epoch change %0d beyond the budget",
           book_index,
           changes_since(
               book_index, boundary_prev
           ) + 1
           ));
    end
    if (model_epoch[book_index] % 16 == 15) wraps++;
    model_epoch[book_index]++;
    model_changes[book_index].push_back(cycle);
    if (queue != NO_QUEUE) queue_advanced[queue] = 1'b1;
  endfunction

  // A stale cause with no slot
  function automatic void model_cause(input int unsigned book_index);
    if (model_state[book_index] == ST_BUILDING) model_flag[book_index] = 1'b1;
    else model_state[book_index] = ST_STALE;
  endfunction

  // Sweep pulses of this cycle
  function automatic void model_passes();
    if (pulse_ord) begin
      if (ord_pass_start >= boundary_last) ord_qualified = 1'b1;
      ord_pass_start = cycle;
    end
    if (pulse_far && FAR_LEVELS) begin
      if (far_pass_start >= boundary_last) far_qualified = 1'b1;
      far_pass_start = cycle;
    end
    if (ord_qualified && (far_qualified || !FAR_LEVELS)) begin
      boundary_prev = boundary_last;
      boundary_last = cycle;
      ord_qualified = 1'b0;
      far_qualified = 1'b0;
    end
  endfunction

  // Compare epochs, which change only where the reference applies a CLEAR
  task automatic observe_epochs();
    int unsigned got;
    for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
      got = dut.epoch_q[index];
      if (got != (model_epoch[index] % 16)) begin
        fail($sformatf("book %0d epoch %0d, expected %0d", index, got, model_epoch[index] % 16));
      end
    end

    // A rebuild that the budget allows must request the engine port soon, unless the port
    // already serves a request
    for (int unsigned index = 0; index < PARK_QUEUES; index++) begin
      if (queue_busy[index] && queue_quiet_seen[index] && !queue_started[index]) begin
        if (eng.req[ENG_SNAP]) begin
          queue_waited[index] = 0;
        end else if (budget_allows(queue_book[index])) begin
          queue_waited[index]++;
          if (queue_waited[index] > ADVANCE_WITHIN) begin
            fail($sformatf("queue %0d book %0d did not start its rebuild", index, queue_book[index]
                 ));
            queue_waited[index] = 0;
          end
        end else begin
          queue_waited[index] = 0;
        end
      end
    end
  endtask

  // Check each granted engine slot and send it down to S11
  task automatic observe_grant();
    gob_eng_cmd_t cmd;
    gob_slot_t    slot;
    int unsigned  queue;
    if (eng.gnt[ENG_SNAP]) begin
      cmd   = eng.cmd[ENG_SNAP];
      queue = book_queue[cmd.book];
      if (queue == NO_QUEUE || !queue_quiet_seen[queue]) begin
        fail($sformatf("engine slot for book %0d before its book was quiet", cmd.book));
      end else if (queue_rows[queue] == 0 && !budget_allows(cmd.book)) begin
        fail($sformatf("engine slot for book %0d beyond its epoch budget", cmd.book));
      end else begin
        if (32'(cmd.wrow) != queue_rows[queue] || cmd.side_zero != (queue_rows[queue] == 0)
            || !cmd.lvl_we || !cmd.lvl_zero || cmd.lvl_re || cmd.side_re || cmd.side_we
            || cmd.pull_merge) begin
          fail($sformatf("engine slot %0d of book %0d: %p", queue_rows[queue], cmd.book, cmd));
        end
        queue_rows[queue]++;
        queue_last_gnt[queue] = cycle;
        queue_started[queue]  = 1'b1;
      end
      slot        = '0;
      slot.valid  = 1'b1;
      slot.kind   = SLOT_ENGINE;
      slot.engine = ENG_SNAP;
      slot.eng    = cmd;
      slot.book   = cmd.book;
      eng_slots.push_back(slot);
      eng_due.push_back(cycle + ISSUE_TO_S11);
    end
  endtask

  // Check releases
  task automatic observe_releases();
    for (int unsigned index = 0; index < PARK_QUEUES; index++) begin
      if (clear.release_queue[index]) begin
        if (!queue_busy[index] || !queue_bound[index]) begin
          fail($sformatf("queue %0d released while not bound", index));
        end else if (queue_rows[index] != LVL_ROWS_PER_WIN) begin
          fail(
              $sformatf(
              "queue %0d released after %0d of %0d rows", index, queue_rows[index], LVL_ROWS_PER_WIN
              ));
        end else if (cycle - queue_last_gnt[index] < DRAIN_CYCLES) begin
          fail($sformatf(
               "queue %0d released %0d cycles after its last slot",
               index,
               cycle - queue_last_gnt[index]
               ));
        end
        releases++;
        queue_busy[index]             = 1'b0;
        queue_bound[index]            = 1'b0;
        book_queue[queue_book[index]] = NO_QUEUE;
      end
    end
  endtask

  // One cycle: shift the slots, drive the inputs, check, then apply the cycle to the reference
  task automatic step();
    int unsigned bound;
    int unsigned pick_lane;
    @(negedge clk);
    if (!rst_n) return;

    // Registered outputs of the last edge
    if (ctl_want && bookctl.ack) begin
      ctl_seen_state = bookctl.state;
      ctl_seen_flag  = bookctl.rebuild_stale;
      ctl_seen_epoch = bookctl.epoch;
      if (bookctl.state !== model_state[ctl_book] || bookctl.epoch !== 4'(model_epoch[ctl_book])
          || bookctl.rebuild_stale !== model_flag[ctl_book]) begin
        fail($sformatf(
             "book %0d register read state %0d flag %0b epoch %0d",
             ctl_book,
             bookctl.state,
             bookctl.rebuild_stale,
             bookctl.epoch
             ));
      end
      ctl_want = 1'b0;
      ctl_done = 1'b1;
      ctl_hold = 1'b1;
    end else begin
      ctl_hold = 1'b0;
    end
    observe_epochs();
    observe_releases();

    // Slots
    pipe.s[12] = pipe.s[11];
    if (eng_due.size() != 0 && eng_due[0] <= cycle) begin
      pipe.s[11] = eng_slots.pop_front();
      void'(eng_due.pop_front());
    end else begin
      pipe.s[11] = next_slot();
    end

    // Park-queue side
    bound = 0;
    for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
      clear.quiet[queue] = queue_busy[queue] && queue_bound[queue] && !hold_quiet
                        && cycle >= queue_quiet_at[queue];
      if (clear.quiet[queue]) queue_quiet_seen[queue] = 1'b1;
      bound += queue_busy[queue];
    end
    if (bound > most_bound) most_bound = bound;
    eng.gnt = '0;
    eng.gnt[ENG_SNAP] = eng.req[ENG_SNAP] && ($urandom_range(1, 100) <= grant_percent);
    observe_grant();

    // Lookups and pulses, the S3 book offered through a random lane or as the other book
    book.book = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    for (int lane = 0; lane < DIR_PER_ROW; lane++) begin
      book.lane_book[lane] = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    end
    pick_lane       = $urandom_range(0, DIR_PER_ROW);
    book.lane_pick  = '0;
    book.other_book = book.book;
    if (pick_lane < DIR_PER_ROW) begin
      book.lane_book[pick_lane] = book.book;
      book.lane_pick[pick_lane] = 1'b1;
      book.other_book           = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    end
    for (int lookup = 0; lookup < ORD_SWEEP_LOOKUPS; lookup++) begin
      bookst.sweep_book[lookup] = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    end
    for (int lookup = 0; lookup < FAR_SWEEP_LOOKUPS; lookup++) begin
      bookst.far_sweep_book[lookup] = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    end
    bookst.rc_book        = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    bookst.sweep_pass     = pulse_ord;
    bookst.far_sweep_pass = pulse_far;
    bookst.rc_stale       = rc_pulse;
    bookst.rc_stale_book  = BOOK_W'(rc_book_now);
    bookctl.req           = ctl_want || ctl_hold;
    bookctl.mark_stale    = ctl_mark;
    bookctl.book          = BOOK_W'(ctl_book);
    #1;

    // Combinational outputs
    if (bookst.epoch_s3 !== 4'(model_epoch[book.book])) begin
      fail($sformatf("epoch_s3 of book %0d is %0d", book.book, bookst.epoch_s3));
    end
    for (int lookup = 0; lookup < ORD_SWEEP_LOOKUPS; lookup++) begin
      if (bookst.sweep_epoch[lookup] !== 4'(model_epoch[bookst.sweep_book[lookup]])) begin
        fail($sformatf("sweep epoch lookup %0d mismatch", lookup));
      end
    end
    for (int lookup = 0; lookup < FAR_SWEEP_LOOKUPS; lookup++) begin
      if (bookst.far_sweep_epoch[lookup] !== 4'(model_epoch[bookst.far_sweep_book[lookup]])) begin
        fail($sformatf("far sweep epoch lookup %0d mismatch", lookup));
      end
    end
    if (bookst.rc_epoch !== 4'(model_epoch[bookst.rc_book])) begin
      fail("epoch lookup mismatch");
    end
    model_slot(pipe.s[12]);

    // Bind the queue of a CLEAR that passed S12
    if (pipe.s[12].valid && pipe.s[12].tracked && pipe.s[12].kind == SLOT_EVENT
        && pipe.s[12].evt.etype == EV_CLEAR) begin
      queue_bound[pipe.s[12].park_queue]    = 1'b1;
      queue_quiet_at[pipe.s[12].park_queue] = cycle + $urandom_range(2, 24);
      clears_bound++;
    end

    // Causes without a slot land after the slot
    if (ctl_want && ctl_mark && !bookctl.ack) model_cause(ctl_book);
    if (rc_pulse && FAR_LEVELS) model_cause(rc_book_now);
    model_passes();
    pulse_ord = 1'b0;
    pulse_far = 1'b0;
    rc_pulse  = 1'b0;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Run until the script has issued and every queue is free
  task automatic settle(input string what);
    int unsigned waited;
    waited = 0;
    while (script.size() != 0 || any_busy() || eng_slots.size() != 0 || pipe.s[11].valid
           || pipe.s[12].valid) begin
      step();
      waited++;
      if (waited > 20_000) begin
        fail({what, ": did not settle"});
        return;
      end
    end
    run(4);
  endtask

  // Register request through the stand-in
  task automatic request(input bit mark, input int unsigned book_index);
    ctl_want = 1'b1;
    ctl_mark = mark;
    ctl_book = book_index;
    ctl_done = 1'b0;
    while (!ctl_done) step();
    step();
  endtask

  function automatic void expect_state(input string what, input int unsigned book_index,
                                       input gob_state_e want);
    if (model_state[book_index] != want) begin
      fail($sformatf(
           "%s: book %0d reference state %0d, expected %0d",
           what,
           book_index,
           model_state[book_index],
           want
           ));
    end
  endfunction

  // One rebuild of a book with snapshot orders, ending in LIVE
  task automatic rebuild(input int unsigned book_index, input int unsigned orders,
                         input gob_exc_e lost = EXC_NONE);
    script.push_back(event_slot(book_index, EV_CLEAR));
    for (int unsigned order = 0; order < orders; order++) begin
      script.push_back(event_slot(book_index, EV_ADD));
    end
    if (lost != EXC_NONE) script.push_back(event_slot(book_index, EV_ADD, lost));
    script.push_back(event_slot(book_index, EV_LIVE));
  endtask

  // Pulse the sweepers, far first, until the reference sees a boundary
  task automatic pass_boundary();
    longint earlier;
    earlier = boundary_last;
    while (boundary_last == earlier) begin
      pulse_far = 1'b1;
      run($urandom_range(1, 5));
      pulse_ord = 1'b1;
      run($urandom_range(1, 5));
    end
  endtask

  // Pulse both sweepers together twice, which leaves a boundary with both passes starting on it
  task automatic sync_passes();
    repeat (2) begin
      pulse_ord = 1'b1;
      pulse_far = 1'b1;
      run(3);
    end
  endtask

  function automatic void expect_waiting(input string what, input int unsigned book_index,
                                         input int unsigned changes);
    if (model_epoch[book_index] != changes || book_queue[book_index] == NO_QUEUE) begin
      fail($sformatf(
           "%s: book %0d at %0d changes, not waiting", what, book_index, model_epoch[book_index]));
    end else begin
      epoch_waits++;
    end
  endfunction

  function automatic bit any_busy();
    for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
      if (queue_busy[queue]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic do_reset(input int unsigned cycles);
    rst_n = 1'b0;
    pipe.s[11] = '0;
    pipe.s[12] = '0;
    ctl_want = 1'b0;
    ctl_hold = 1'b0;
    bookctl.req = 1'b0;
    clear.quiet = '0;
    eng.gnt = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Test sequence
  initial begin
    int unsigned book_index;

    errors        = 0;
    hold_quiet    = 1'b0;
    grant_percent = 60;
    random_on     = 1'b0;
    random_books  = NUM_BOOKS;
    pulse_ord     = 1'b0;
    pulse_far     = 1'b0;
    rc_pulse      = 1'b0;
    rc_book_now   = 0;
    ctl_want      = 1'b0;
    ctl_hold      = 1'b0;
    ctl_mark      = 1'b0;
    ctl_book      = 0;
    clears_bound  = 0;
    releases      = 0;
    most_bound    = 0;
    lives_stale   = 0;
    lives_live    = 0;
    epoch_waits   = 0;
    wraps         = 0;
    for (int stage = 1; stage <= STAGES; stage++) pipe.s[stage] = '0;
    book.book             = '0;
    book.lane_book        = '0;
    book.lane_pick        = '0;
    book.other_book       = '0;
    bookst.sweep_book     = '0;
    bookst.far_sweep_book = '0;
    bookst.rc_book        = '0;
    bookst.sweep_pass     = 1'b0;
    bookst.far_sweep_pass = 1'b0;
    bookst.rc_stale       = 1'b0;
    bookst.rc_stale_book  = '0;
    bookst.clear_hold     = '0;
    bookctl.mark_stale    = 1'b0;
    bookctl.book          = '0;

    $display("gob_snap_tb: reset (FAR_LEVELS %0d)", FAR_LEVELS);
    do_reset(4);
    run(4);

    $display("gob_snap_tb: book states after reset");
    for (int unsigned index = 0; index < NUM_BOOKS; index += (NUM_BOOKS > 64) ? 37 : 1) begin
      request(1'b0, index);
    end

    $display("gob_snap_tb: CLEAR, snapshot, LIVE");
    rebuild(1, 6);
    settle("clear and live");
    expect_state("clear and live", 1, ST_LIVE);

    $display("gob_snap_tb: rejected snapshot order, then LIVE ends STALE");
    rebuild(2, 3, EXC_PRICE_RANGE);
    settle("lost order");
    expect_state("lost order", 2, ST_STALE);

    $display("gob_snap_tb: level overflow and far-full during a rebuild");
    script.push_back(event_slot(3, EV_CLEAR));
    script.push_back(event_slot(3, EV_ADD));
    script.push_back(event_slot(3, EV_ADD));
    script[$].lvl_overflow = 1'b1;
    script.push_back(event_slot(3, EV_LIVE));
    script.push_back(event_slot(4, EV_CLEAR));
    script.push_back(event_slot(4, EV_ADD));
    script[$].far_full = 1'b1;
    script.push_back(event_slot(4, EV_LIVE));
    settle("overflow and far-full");
    expect_state("overflow", 3, ST_STALE);
    expect_state("far-full", 4, ST_STALE);

    $display("gob_snap_tb: CLEAR of a STALE book, then a clean rebuild");
    rebuild(2, 2);
    settle("stale rebuilt");
    expect_state("stale rebuilt", 2, ST_LIVE);

    $display("gob_snap_tb: engine drop and stale command during a rebuild");
    script.push_back(event_slot(5, EV_CLEAR));
    script.push_back(event_slot(5, EV_ADD));
    settle("engine drop, building");
    rc_book_now = 5;
    rc_pulse    = 1'b1;
    step();
    expect_state("engine drop keeps BUILDING", 5, ST_BUILDING);
    script.push_back(event_slot(5, EV_LIVE));
    settle("engine drop, live");
    expect_state("engine drop", 5, FAR_LEVELS ? ST_STALE : ST_LIVE);
    script.push_back(event_slot(6, EV_CLEAR));
    settle("command, building");
    request(1'b1, 6);
    expect_state("command keeps BUILDING", 6, ST_BUILDING);
    request(1'b0, 6);
    script.push_back(event_slot(6, EV_LIVE));
    settle("command, live");
    expect_state("command", 6, ST_STALE);

    $display("gob_snap_tb: LIVE on books that are not building");
    script.push_back(event_slot(7, EV_LIVE));
    script.push_back(event_slot(6, EV_LIVE));
    settle("live without rebuild");
    expect_state("live on LIVE", 7, ST_LIVE);
    expect_state("live on STALE", 6, ST_STALE);

    $display("gob_snap_tb: five CLEARs back to back");
    hold_quiet = 1'b1;
    most_bound = 0;
    for (int unsigned index = 0; index < 5; index++) begin
      script.push_back(event_slot(8 + index, EV_CLEAR));
    end
    for (int unsigned index = 0; index < 5; index++) begin
      script.push_back(event_slot(8 + index, EV_ADD));
      script.push_back(event_slot(8 + index, EV_LIVE));
    end
    run(60);
    if (most_bound != PARK_QUEUES || script.size() != 11) begin
      fail($sformatf("five CLEARs: %0d bound at once, %0d slots held", most_bound, script.size()));
    end
    if (eng.req[ENG_SNAP]) fail("engine slot requested before the books were quiet");
    hold_quiet = 1'b0;
    settle("five clears");
    for (int unsigned index = 0; index < 5; index++) begin
      expect_state("five clears", 8 + index, ST_LIVE);
    end

    $display("gob_snap_tb: epoch budget and the pass boundary");
    book_index = 13;
    pass_boundary();
    for (int unsigned round = 0; round < 5; round++) rebuild(book_index, 1);
    settle("five rounds");
    pass_boundary();
    for (int unsigned round = 0; round < 10; round++) rebuild(book_index, 1);
    settle("ten rounds");
    if (changes_since(book_index, boundary_prev) != BUDGET) begin
      fail($sformatf(
           "budget test: %0d changes in the window", changes_since(book_index, boundary_prev)));
    end
    rebuild(book_index, 2);
    run(300);
    expect_waiting("sixteenth change", book_index, 15);
    request(1'b0, book_index);
    expect_state("waiting CLEAR keeps LIVE", book_index, ST_LIVE);
    request(1'b1, book_index);
    expect_state("stale command before the CLEAR is applied", book_index, ST_STALE);
    if (FAR_LEVELS) begin
      pulse_ord = 1'b1;
      run(100);
      expect_waiting("one sweeper's pass", book_index, 15);
    end
    pass_boundary();
    settle("sixteenth change");
    if (model_epoch[book_index] != 16) fail("sixteenth change did not happen after the boundary");
    expect_state("after the wait", book_index, ST_LIVE);

    if (FAR_LEVELS) begin
      $display("gob_snap_tb: a pass under way at the boundary does not count");
      book_index = 14;
      sync_passes();
      for (int unsigned round = 0; round < 15; round++) rebuild(book_index, 1);
      settle("fifteen rounds");
      pulse_far = 1'b1;
      run(3);
      pulse_ord = 1'b1;
      run(3);
      rebuild(book_index, 1);
      run(200);
      expect_waiting("after the boundary", book_index, 15);
      pulse_far = 1'b1;
      run(3);
      pulse_ord = 1'b1;
      run(200);
      expect_waiting("far pass under way", book_index, 15);
      pulse_far = 1'b1;
      settle("far pass ended");
      if (model_epoch[book_index] != 16) fail("rebuild after the full far pass did not finish");
    end

    $display("gob_snap_tb: epoch wrap during snapshot rebuilds");
    book_index = 15;
    for (int unsigned round = 0; round < 40; round++) begin
      rebuild(book_index, $urandom_range(0, 4), ($urandom_range(0, 3
              ) == 0) ? EXC_PRICE_RANGE : EXC_NONE);
      if (round % 6 == 5) begin
        settle("wrap rounds");
        pass_boundary();
      end
    end
    settle("wrap");
    if (model_epoch[book_index] != 40) begin
      fail($sformatf("wrap test reached %0d changes", model_epoch[book_index]));
    end

    $display("gob_snap_tb: reset in mid-rebuild");
    hold_quiet = 1'b1;
    for (int unsigned index = 0; index < 3; index++) rebuild(index, 2);
    run(30);
    hold_quiet = 1'b0;
    run(6);
    do_reset(3);
    run(40);
    if (eng.req[ENG_SNAP] || clear.release_queue != '0) fail("rebuild survived the reset");
    for (int unsigned index = 0; index < 3; index++) request(1'b0, index);

    $display("gob_snap_tb: %0d cycles of random slots, CLEARs, commands and drops", RANDOM_CYCLES);
    random_on    = 1'b1;
    random_books = (NUM_BOOKS < 24) ? NUM_BOOKS : 24;
    for (int unsigned chunk = 0; chunk < RANDOM_CYCLES / 100; chunk++) begin
      run($urandom_range(50, 100));
      if ($urandom_range(0, 3) == 0) begin
        rc_book_now = $urandom_range(0, random_books - 1);
        rc_pulse    = 1'b1;
      end
      if ($urandom_range(0, 2) == 0) pulse_ord = 1'b1;
      if ($urandom_range(0, 2) == 0) pulse_far = 1'b1;
      grant_percent = $urandom_range(10, 100);
      if ($urandom_range(0, 4) == 0)
        request($urandom_range(0, 1), $urandom_range(0, random_books - 1));
    end
    random_on = 1'b0;
    repeat (4) pass_boundary();
    settle("random");

    $display("gob_snap_tb: %0d CLEARs bound, %0d released, %0d LIVE, %0d ended STALE",
             clears_bound, releases, lives_live, lives_stale);
    $display("gob_snap_tb: %0d budget waits, %0d epoch wraps", epoch_waits, wraps);
    if (releases == 0 || lives_stale == 0 || lives_live == 0 || wraps == 0 || epoch_waits == 0) begin
      fail("traffic did not reach every case");
    end

    if (errors == 0) begin
      $display("PASS gob_snap_tb (%0d cycles)", cycle);
    end else begin
      $display("FAIL gob_snap_tb: %0d errors", errors);
      $fatal(1, "FAIL gob_snap_tb");
    end
    $finish;
  end

endmodule
