// Testbench environment

class gob_env;

  virtual gob_tb_if   vif;
  gob_ref_model       model;
  gob_update_checker  matcher;
  gob_latency_monitor latency;
  gob_strategy        strategy;
  gob_feed            feed;
  gob_csr_driver      csr;
  gob_exc_checker     exceptions;

  int                 topn_levels;
  bit                 far_levels;

  // Far-full replay: updates and exceptions are checked at the end against a model that is given
  // the design's FAR_FULL drops, with register writes kept in stream order
  bit                 far_replay;
  gob_register_op_t   register_ops   [$];
  longint             init_timeout        = 20000;
  longint             quiesce_timeout     = 100000;
  int                 resets;

  function new(virtual gob_tb_if vif, int topn_levels, bit far_levels);
    this.vif         = vif;
    this.topn_levels = topn_levels;
    this.far_levels  = far_levels;
    model            = new(topn_levels, far_levels);
    matcher          = new(model);
    latency          = new(model);
    latency.matcher  = matcher;
    strategy         = new(vif, matcher, latency);
    feed             = new(vif, model, strategy, latency);
    csr              = new(vif);
    feed.csr         = csr;
    exceptions       = new(csr, model);
    feed.exceptions  = exceptions;
    feed.trace       = $test$plusargs("trace");
    strategy.trace   = feed.trace;
    far_replay       = $test$plusargs("far_replay");
    if (far_replay) begin
      feed.logging                = 1;
      strategy.deferred           = 1;
      exceptions.collect_far_full = 1;
    end
  endfunction

  function void log_register(gob_register_kind_e kind, int unsigned first, int unsigned second,
                             bit valid);
    gob_register_op_t entry;
    if (!far_replay) return;
    entry.kind         = kind;
    entry.first        = first;
    entry.second       = second;
    entry.valid        = valid;
    entry.beats_before = feed.log.size();
    register_ops.push_back(entry);
  endfunction

  // Start the models, hold the block in reset and wait for the walk
  task start();
    vif.s_axis_tvalid <= 0;
    vif.s_axis_tdata  <= '0;
    vif.m_axis_tready <= 0;
    csr.idle();
    fork
      feed.run();
      strategy.run();
      watch_late_pulls();
    join_none
    reset_block(4);
    check_build();
  endtask

  // Every late far pull that excused an update is counted in CNT_PULL_LATE by the time the update
  // has been taken, so a read after it must show at least as many
  task watch_late_pulls();
    longint          needed;
    longint          confirmed;
    longint unsigned value;
    int              resets_before;
    confirmed = 0;
    forever begin
      @(posedge vif.clk);
      needed = latency.late_pulls + matcher.late_since_reset;
      if (needed < confirmed) confirmed = 0;
      if (needed == confirmed || !far_levels || vif.rst_n !== 1'b1 || strategy.deferred) continue;
      resets_before = resets;
      csr.read_counter("PULL_LATE", value);
      if (resets == resets_before && value < needed) begin
        tb_error($sformatf(
                 "counter PULL_LATE reads %0d after %0d late far pulls were excused", value, needed
                 ));
      end
      confirmed = needed;
    end
  endtask

  // Size registers against the size set of the package
  task check_build();
    int unsigned value;
    string       names   [4];
    int unsigned expected[4];
    names    = '{"BUILD_BOOKS", "BUILD_WIN_TICKS", "BUILD_LOCATES", "BUILD_ORDERS"};
    expected = '{NUM_BOOKS, WIN_TICKS, DIR_LOCATES, ORD_ENTRIES};
    foreach (names[index]) begin
      csr.read(reg_addr(names[index]), value);
      if (value != expected[index]) begin
        tb_error($sformatf("%s reads %0d, size set %0d", names[index], value, expected[index]));
      end
    end
  endtask

  // Clear every model as the block resets
  function void on_reset();
    model.reset();
    matcher.reset();
    latency.reset();
    strategy.reset();
    feed.reset();
    resets++;
    exceptions.reset();
  endfunction

  task reset_block(int cycles);
    if (far_replay && vif.rst_n === 1'b1) begin
      tb_error("a reset in the middle of a test cannot be replayed with +far_replay");
    end
    @(posedge vif.clk);
    vif.rst_n <= 0;
    @(posedge vif.clk);
    on_reset();
    csr.idle();
    repeat (cycles - 1) @(posedge vif.clk);
    vif.rst_n <= 1;
    wait_init();

    // Nothing waits at the output after a reset
    if (strategy.mode == READY_HIGH) latency.arm(vif.cycle);
  endtask

  task wait_init();
    longint      began;
    int unsigned status;
    began = vif.cycle;
    do begin
      @(posedge vif.clk);
      if (vif.cycle - began > init_timeout) tb_error("s_axis_tready never rose after reset");
    end while (!vif.s_axis_tready);
    csr.read(reg_addr("STATUS"), status);
    if ((status & reg_addr("STATUS_INIT_DONE_MASK")) == 0) tb_error("STATUS shows no init done");
    $display("init walk done after %0d cycles", vif.cycle - began);
  endtask

  // Wait for every beat taken and its pipeline slot gone
  task drain_pipeline();
    feed.wait_done();
    repeat (STAGES + 10) @(posedge vif.clk);
  endtask

  // Wait until every due update has left
  task quiesce();
    longint began;
    int     unsent;
    string  first;
    feed.wait_done();
    began = vif.cycle;
    forever begin
      repeat (8) @(posedge vif.clk);
      // Stored updates are checked later, so only the output going quiet counts
      unsent = strategy.deferred ? 0 : matcher.unsent(first);
      if (unsent == 0 && vif.cycle - strategy.last_valid > 64
          && vif.cycle - feed.last_accept_any > 64) begin
        break;
      end
      if (vif.cycle - began > quiesce_timeout) begin
        if (!strategy.deferred) void'(matcher.clears_unsent(1));
        tb_error($sformatf("quiesce: %0d book sides never published, first %s", unsent, first));
        break;
      end
    end
  endtask

  // Register commands, taken after every beat before them has passed
  // A directory write that would give a book a second locate must answer SLVERR
  task set_directory(int unsigned locate, int unsigned book, bit valid);
    bit refused;
    drain_pipeline();
    write_directory(locate, book, valid, refused);
  endtask

  // Write a directory entry at once, check it against the one-locate rule and apply it to the
  // model
  task write_directory(int unsigned locate, int unsigned book, bit valid, output bit refused,
                       input bit selected = 0);
    gob_dir_outcome_e outcome;
    outcome = model.directory_outcome(locate, book, valid);
    csr.set_directory(locate, book, valid, refused, selected);
    if (refused != (outcome == DIR_REFUSED)) begin
      tb_error($sformatf(
               "directory write of locate %0d to book %0d %s, expected %s",
               locate,
               book,
               refused ? "refused" : "taken",
               (outcome == DIR_REFUSED) ? "SLVERR" : "OKAY"
               ));
    end
    if (!refused) void'(model.set_directory(locate, book, valid));
    if (!refused) log_register(REG_DIRECTORY, locate, book, valid);
  endtask

  task set_base(int unsigned book, int unsigned price);
    drain_pipeline();
    csr.set_base(book, price);
    model.set_base(book, price);
    log_register(REG_BASE, book, price, 1);
  endtask

  task mark_stale(int unsigned book);
    drain_pipeline();
    csr.mark_stale(book);
    model.mark_stale(book);
    log_register(REG_STALE, book, 0, 1);
  endtask

  // Flush the exception queue while beats flow, and tell the checker which entries it takes
  task flush_exceptions(int delay);
    repeat (delay) @(posedge vif.clk);
    csr.write(reg_addr("CTRL"), reg_addr("CTRL_EXCQ_FLUSH_MASK"));
    exceptions.note_flush(csr.write_taken, csr.write_answered);
  endtask

  // Book state and epoch by register against the model
  task check_book_state(int unsigned book);
    bit          stale;
    int unsigned value;
    int unsigned state;
    int unsigned epoch;
    drain_pipeline();
    csr.write(reg_addr("BOOK_SEL"), book);
    csr.read(reg_addr("BOOK_STATE"), value);
    state = (value & reg_addr("BOOK_STATE_STATE_MASK")) >> reg_addr("BOOK_STATE_STATE_SHIFT");
    epoch = (value & reg_addr("BOOK_STATE_EPOCH_MASK")) >> reg_addr("BOOK_STATE_EPOCH_SHIFT");
    if (state != model.state_of(book) || epoch != model.epoch_of(book)) begin
      tb_error($sformatf(
               "book %0d reads state %0d epoch %0d, model state %0d epoch %0d",
               book,
               state,
               epoch,
               model.state_of(
                   book
               ),
               model.epoch_of(
                   book
               )
               ));
    end
    $display("book %0d: state %0d epoch %0d as expected", book, state, epoch);

    // Stale flag of a rebuild, 0 outside BUILDING
    stale = (value & reg_addr("BOOK_STATE_REBUILD_STALE_MASK")) != 0;
    if (stale != (model.state_of(
            book
        ) == ST_BUILDING && model.stale_flag.exists(
            book
        ) && model.stale_flag[book])) begin
      tb_error($sformatf("book %0d reads REBUILD_STALE %0d against the model", book, stale));
    end
  endtask

  // Compare every counter the model keeps
  task check_counters();
    longint unsigned value;
    string           names [$];
    names = '{
        "ACC_OTHER",
        "ACC_ADD",
        "ACC_CANCEL",
        "ACC_EXECUTE",
        "ACC_DELETE",
        "ACC_REPLACE",
        "ACC_CLEAR",
        "ACC_LIVE",
        "UNTRACKED",
        "SEQ_GAP",
        "EXC_UNKNOWN_ID",
        "EXC_DUPLICATE_ADD",
        "EXC_TABLE_FULL",
        "EXC_PRICE_RANGE",
        "EXC_BAD_TYPE",
        "EXC_QTY_MISMATCH",
        "EXC_LEVEL_OVERFLOW",
        "EXC_FAR_FULL"
    };
    foreach (names[index]) begin
      csr.read_counter(names[index], value);
      if (value != model.counter(names[index])) begin
        tb_error($sformatf(
                 "counter %s reads %0d, model %0d", names[index], value, model.counter(names[index])
                 ));
      end
    end
    csr.read_counter("UPD_SENT", value);
    if (value != strategy.received_since_reset) begin
      tb_error(
          $sformatf(
          "counter UPD_SENT reads %0d, %0d updates received", value, strategy.received_since_reset
          ));
    end
    check_output_counters();
    check_stall_counters();
    check_recentering_counters();
    check_book_counters();
    check_stash();
    $display("counters: %0d compared", names.size() + 1);
    foreach (names[index]) begin
      string padded;
      padded = names[index];
      while (padded.len() < 20) padded = {padded, " "};
      if (model.counter(names[index]) != 0)
        $display("  %s %0d", padded, model.counter(names[index]));
    end
  endtask

  function void counter_at_most(string name, longint unsigned value, longint unsigned limit,
                                string reason);
    if (value > limit) begin
      tb_error($sformatf("counter %s reads %0d, at most %0d %s", name, value, limit, reason));
    end
  endfunction

  function void counter_equal(string name, longint unsigned value, longint unsigned expected,
                              string reason);
    if (value != expected) begin
      tb_error($sformatf("counter %s reads %0d, expected %0d %s", name, value, expected, reason));
    end
  endfunction

  // Every published view is sent or replaced by a later one, and none of them twice, which a late
  // far pull upsets
  task check_output_counters();
    longint unsigned sent;
    longint unsigned direct;
    longint unsigned conflated;
    longint unsigned late;
    longint          published;
    csr.read_counter("UPD_SENT", sent);
    csr.read_counter("UPD_DIRECT", direct);
    csr.read_counter("UPD_CONFLATED", conflated);
    csr.read_counter("PULL_LATE", late);
    published = 0;
    foreach (model.book_updates[book]) published += model.book_updates[book];
    counter_at_most("UPD_DIRECT", direct, sent, "with that many updates sent");
    if (late == 0) begin
      if (sent + conflated > published) begin
        tb_error($sformatf(
                 "counters UPD_SENT %0d and UPD_CONFLATED %0d, model published only %0d",
                 sent,
                 conflated,
                 published
                 ));
      end

      // Ready from reset on and no event of both sides, so every update took the direct path
      if (!strategy.ready_dropped && model.counter("BOTH_SIDES") == 0) begin
        counter_equal("UPD_DIRECT", direct, sent, "with the output always ready");
        counter_equal("UPD_CONFLATED", conflated, 0, "with the output always ready");
      end
    end
    $display("counters: %0d updates sent, %0d direct, %0d conflated, %0d published", sent, direct,
             conflated, published);
  endtask

  // Stalls that the specification ties to causes the model knows
  task check_stall_counters();
    longint unsigned value;
    longint unsigned others;
    bit              parking;
    string           names   [$];

    // One cycle after each REPLACE, all of them when no other cause can share the cycle
    others = 0;
    names  = '{"STALL_ENGINE", "STALL_REPLAY", "STALL_PARK_FULL", "STALL_CLEAR_WAIT"};
    foreach (names[index]) begin
      csr.read_counter(names[index], value);
      others += value;
    end
    csr.read_counter("STALL_REPLACE", value);
    if (others == 0) counter_equal("STALL_REPLACE", value, model.counter("ACC_REPLACE"), "");
    else counter_at_most("STALL_REPLACE", value, model.counter("ACC_REPLACE"), "REPLACEs");

    // No CLEAR, no wait for a park queue
    csr.read_counter("STALL_CLEAR_WAIT", value);
    if (model.counter("ACC_CLEAR") == 0)
      counter_equal("STALL_CLEAR_WAIT", value, 0, "with no CLEAR");

    // Only a CLEAR or a recentering parks a book, and only they and far pulls want engine slots
    parking = model.counter("ACC_CLEAR") != 0 || model.recenter_events != 0;
    if (!parking) begin
      csr.read_counter("STALL_REPLAY", value);
      counter_equal("STALL_REPLAY", value, 0, "with no book parked");
      csr.read_counter("STALL_PARK_FULL", value);
      counter_equal("STALL_PARK_FULL", value, 0, "with no book parked");
      if (!far_levels) begin
        csr.read_counter("STALL_ENGINE", value);
        counter_equal("STALL_ENGINE", value, 0, "with no engine at work");
      end
    end
  endtask

  // Recentering counters, as far as the model can tell them
  task check_recentering_counters();
    longint unsigned value;
    longint unsigned late;
    longint unsigned slides;
    longint unsigned jumps;
    int unsigned     longest;
    longint          seen;
    string           names   [$];

    // Lost engine evictions have no event, so every test keeps the far store below them
    csr.read_counter("FAR_FULL_ENGINE", value);
    counter_equal("FAR_FULL_ENGINE", value, 0, "below the load at which evictions lose levels");

    // Every excused late far pull was counted. When every view change was checked, each held
    // view was excused, so the count lies between the excusing updates and the views they held.
    csr.read_counter("PULL_LATE", late);
    seen = matcher.late_since_reset + latency.late_pulls;
    if (late < seen) begin
      tb_error($sformatf("counter PULL_LATE reads %0d, %0d late pulls excused", late, seen));
    end
    if (latency.enforce && latency.all_checked && far_levels) begin
      if (late > 0 && seen == 0) begin
        tb_error($sformatf("counter PULL_LATE reads %0d, and no update was held", late));
      end
      counter_at_most("PULL_LATE", late, latency.held_views + matcher.late_since_reset,
                      "views held");
    end
    // Without a far level since reset there is no far pull to wait for
    if (far_levels && !model.far_seen)
      counter_equal("PULL_LATE", late, 0, "with no far level held");
    $display("counters: PULL_LATE %0d, %0d late pulls excused, %0d checked views held", late, seen,
             latency.held_views);

    // Nothing recenters unless an event may have needed it, and every count is confirmed
    // while no window was lost
    csr.read_counter("SLIDE_DONE", slides);
    csr.read_counter("JUMP_DONE", jumps);
    csr.read_counter("TRIG_WAIT", value);
    if (model.recenter_events == 0) begin
      counter_equal("SLIDE_DONE", slides, 0, "with no recentering needed");
      counter_equal("JUMP_DONE", jumps, 0, "with no recentering needed");
      counter_equal("TRIG_WAIT", value, 0, "with no recentering needed");
    end else if (model.windows_lost == 0) begin
      counter_equal("SLIDE_DONE", slides, model.slides_confirmed, "by the model's windows");
      counter_equal("JUMP_DONE", jumps, model.jumps_confirmed, "by the model's windows");
    end
    $display("counters: %0d slides and %0d jumps, %0d events that may need one, %0d windows lost",
             slides, jumps, model.recenter_events, model.windows_lost);

    // Longest times, 0 with none done. With at most two engines a third trigger must wait, so
    // the limits are checked only when no trigger waited.
    csr.read(reg_addr("RC_SLIDE_MAX"), longest);
    longest &= reg_addr("RC_MAX_CYCLES_MASK");
    if ((slides == 0) != (longest == 0) || (value == 0 && longest > RC_SLIDE_LIMIT)) begin
      tb_error($sformatf(
               "RC_SLIDE_MAX reads %0d after %0d slides, limit %0d, %0d cycles of trigger wait",
               longest,
               slides,
               RC_SLIDE_LIMIT,
               value
               ));
    end
    csr.read(reg_addr("RC_JUMP_MAX"), longest);
    longest &= reg_addr("RC_MAX_CYCLES_MASK");
    if ((jumps == 0) != (longest == 0) || (value == 0 && longest > RC_JUMP_LIMIT)) begin
      tb_error($sformatf(
               "RC_JUMP_MAX reads %0d after %0d jumps, limit %0d, %0d cycles of trigger wait",
               longest,
               jumps,
               RC_JUMP_LIMIT,
               value
               ));
    end

    // Print the claim timer figures
    $display(
        "recentering: %0d slides, longest %0d cycles from claim and %0d from trigger, limit %0d",
        rc_moves[0], rc_claim_longest[0], rc_trigger_longest[0], RC_SLIDE_LIMIT);
    $display(
        "recentering: %0d jumps, longest %0d cycles from claim and %0d from trigger, limit %0d",
        rc_moves[1], rc_claim_longest[1], rc_trigger_longest[1], RC_JUMP_LIMIT);
    $display("recentering: %0d slides and %0d jumps with a trigger waiting, longest %0d and %0d",
             rc_waited[0], rc_waited[1], rc_waited_longest[0], rc_waited_longest[1]);
    $display("recentering: at most %0d trigger-wait cycles in one move, TRIG_WAIT %0d",
             rc_wait_longest, value);
    $display("recentering: %0d releases with no move", rc_unmoved);

    // The no-far build never recenters or pulls
    if (far_levels) return;
    names = '{"TRIG_WAIT", "PULL_LATE", "SLIDE_DONE", "JUMP_DONE"};
    foreach (names[index]) begin
      csr.read_counter(names[index], value);
      counter_equal(names[index], value, 0, "in the no-far build");
    end
  endtask

  task check_stash();
    int unsigned used;
    read_stash_used(used);
    $display("counters: %0d stash entries in use, %0d orders live", used, model.live_orders);
  endtask

  // Book counters of one book against the model. A late far pull sends only the latest of the
  // views that it held, so once any view was held the published count is only bounded.
  task check_book_counts(int unsigned book);
    int unsigned     value;
    int unsigned     causes;
    longint unsigned late;
    longint          expected;
    csr.read_counter("PULL_LATE", late);
    csr.write(reg_addr("BOOK_SEL"), book);
    csr.read(reg_addr("BOOK_APPLIED"), value);
    if (value != model.applied_of(book)) begin
      tb_error($sformatf(
               "book %0d: BOOK_APPLIED reads %0d, model %0d", book, value, model.applied_of(book)));
    end
    csr.read(reg_addr("BOOK_REJECTED"), value);
    if (value != model.rejected_of(book)) begin
      tb_error($sformatf(
               "book %0d: BOOK_REJECTED reads %0d, model %0d", book, value, model.rejected_of(book)
               ));
    end
    csr.read(reg_addr("BOOK_UPDATES"), value);
    expected = model.updates_of(book);
    if (late == 0 ? value != expected : value > expected) begin
      tb_error($sformatf(
               "book %0d: BOOK_UPDATES reads %0d, model %0d with %0d views held",
               book,
               value,
               expected,
               late
               ));
    end
    // Every cause that marked the book must be recorded, and one that met it STALE may be
    csr.read(reg_addr("BOOK_CAUSES"), causes);
    if ((model.causes_of(
            book
        ) & ~causes) != 0 || (causes & ~(model.causes_of(
            book
        ) | model.stale_causes_of(
            book
        ))) != 0) begin
      tb_error($sformatf(
               "book %0d: BOOK_CAUSES reads 0x%02h, model 0x%02h and 0x%02h on a STALE book",
               book,
               causes,
               model.causes_of(
                   book
               ),
               model.stale_causes_of(
                   book
               )
               ));
    end
  endtask

  // Every book of the build, so that a count under the wrong book is seen too
  task check_book_counters();
    for (int unsigned book = 0; book < NUM_BOOKS; book++) check_book_counts(book);
    $display("counters: book counters of %0d books compared, %0d with events", NUM_BOOKS,
             model.book_applied.num());
  endtask

  // Stash entries in use, which can never pass the stash or the live orders, and must hold every
  // live order beyond the table's entries. A CLEAR leaves the entries of the old epoch to the
  // sweeper, so the bounds by live orders hold only without one.
  task read_stash_used(output int unsigned used);
    csr.read(reg_addr("STASH_USED"), used);
    used = used & reg_addr("STASH_USED_COUNT_MASK");
    if (used > STASH_ENTRIES) begin
      tb_error($sformatf("STASH_USED reads %0d, the stash has %0d entries", used, STASH_ENTRIES));
    end
    if (model.counter(
            "ACC_CLEAR"
        ) == 0 && (used > model.live_orders || used + ORD_ENTRIES < model.live_orders)) begin
      tb_error($sformatf(
               "STASH_USED reads %0d with %0d orders live in %0d table entries",
               used,
               model.live_orders,
               ORD_ENTRIES
               ));
    end
  endtask

  // Wait until the book counters of every book with events match the model
  // The output can go quiet while events wait in a park queue behind a CLEAR that is not yet
  // applied, because a BUILDING book publishes nothing, so only the counters show their replay.
  task settle_book_counts();
    longint      began;
    int unsigned applied;
    int unsigned rejected;
    int unsigned books    [$];
    if (model.counter("ACC_CLEAR") == 0) return;
    foreach (model.book_applied[book]) books.push_back(book);
    foreach (model.book_rejected[book]) if (!model.book_applied.exists(book)) books.push_back(book);
    began = vif.cycle;
    foreach (books[index]) begin
      forever begin
        csr.write(reg_addr("BOOK_SEL"), books[index]);
        csr.read(reg_addr("BOOK_APPLIED"), applied);
        csr.read(reg_addr("BOOK_REJECTED"), rejected);
        if (applied == model.applied_of(
                books[index]
            ) && rejected == model.rejected_of(
                books[index]
            )) begin
          break;
        end
        if (vif.cycle - began > quiesce_timeout) begin
          tb_error($sformatf(
                   "settle: book %0d counts %0d applied and %0d rejected, model %0d and %0d",
                   books[index],
                   applied,
                   rejected,
                   model.applied_of(
                       books[index]
                   ),
                   model.rejected_of(
                       books[index]
                   )
                   ));
          return;
        end
        repeat (64) @(posedge vif.clk);
      end
    end
    $display("settle: book counters of %0d books match after %0d cycles", books.size(),
             vif.cycle - began);
  endtask

  // End of every test: publish all, then compare views, exceptions and counters
  task finish_checks();
    int    unsent;
    string first;
    strategy.set_ready(100);
    quiesce();
    if (far_replay) begin
      replay_far_full();

      // Wait for the views still held, because a quiet output was all the deferred check could see
      quiesce();
    end

    // Let parked events replay, then publish what they changed
    settle_book_counts();
    quiesce();
    void'(matcher.clears_unsent(1));
    unsent = matcher.unsent(first);
    if (unsent != 0) tb_error($sformatf("%0d book sides unpublished, first %s", unsent, first));
    check_final_views();
    if (model.errors != 0) tb_error(model.last_error);
    exceptions.final_check();
    check_counters();
    latency.report();
    $display("updates: %0d received, %0d checked", strategy.received, matcher.checked);
    if (matcher.late_pulls > 0) begin
      $display("updates: %0d sent late by a far pull with the side's latest event",
               matcher.late_pulls);
    end
    $display("both-sides events: %0d, bid first checked on the %0d whose book had nothing waiting",
             matcher.both_count, matcher.both_count - matcher.both_excused);
    if (matcher.clears_sent + matcher.clears_merged > 0) begin
      $display(
          "clears: %0d met views still due, sent before the rebuilt book on %0d, conflation possible on %0d",
          matcher.clears_sent + matcher.clears_merged, matcher.clears_sent, matcher.clears_merged);
    end
  endtask

  // The last update of every book side that is not building shows the model's final view
  function void check_final_views();
    gob_view_t   shown;
    int unsigned compared;
    compared = 0;
    for (int unsigned key = 0; key < 2 * NUM_BOOKS; key++) begin
      if (model.state_of(key / 2) == ST_BUILDING) continue;
      shown = matcher.last_update.exists(key) ? matcher.view_of_update(matcher.last_update[key]) :
          '0;
      if (shown != model.view_of(key / 2, key[0])) begin
        tb_error($sformatf(
                 "book %0d side %0d: last update shows %s, final view %s",
                 key / 2,
                 key[0],
                 model.view_text(
                     shown
                 ),
                 model.view_text(
                     model.view_of(key / 2, key[0])
                 )
                 ));
      end
      compared++;
    end
    $display("views: last update of %0d book sides equals the final view", compared);
  endfunction

  // Apply the logged stream to a fresh model that drops the levels the design reported FAR_FULL
  task replay_far_full();
    gob_ref_model      replay;
    gob_update_checker offline;
    gob_model_exc_t    held     [$];
    gob_model_result_t result;
    int                next_op;
    int                far_full;

    exceptions.drain();
    held = exceptions.collected;
    replay = new(topn_levels, far_levels);
    offline = new(replay);
    far_full = 0;
    foreach (held[index]) begin
      if (held[index].reason == EXC_FAR_FULL) begin
        replay.far_full_seq[held[index].seq] = 1;
        far_full++;
      end
      if (held[index].reason == EXC_TABLE_FULL) replay.table_full_seq[held[index].seq] = 1;
    end
    $display("far replay: %0d beats, %0d register writes, %0d FAR_FULL drops", feed.log.size(),
             register_ops.size(), far_full);

    // Register writes before each beat, then the beat
    next_op = 0;
    foreach (feed.log[index]) begin
      while (next_op < register_ops.size() && register_ops[next_op].beats_before <= index) begin
        apply_register(replay, register_ops[next_op]);
        next_op++;
      end
      result = replay.apply(feed.log[index]);
      if (result.tracked && feed.log[index].etype == EV_CLEAR) begin
        offline.note_clear(result, feed.log[index].seq, -1);
      end
    end
    while (next_op < register_ops.size()) begin
      apply_register(replay, register_ops[next_op]);
      next_op++;
    end
    if (replay.errors != 0) tb_error({"far replay: ", replay.last_error});

    // Only the model that ran with the feed saw the recentering counters
    replay.windows_lost     = model.windows_lost;
    replay.slides_confirmed = model.slides_confirmed;
    replay.jumps_confirmed  = model.jumps_confirmed;

    // Updates, then exceptions, against the replay
    offline.gap_found       = matcher.gap_found;
    foreach (strategy.stored[index]) begin
      offline.offer_idle = strategy.stored[index].idle;
      void'(offline.check(strategy.stored[index].update));
    end
    $display("far replay: %0d updates checked", offline.checked);
    model                       = replay;
    matcher                     = offline;
    strategy.matcher            = offline;
    strategy.deferred           = 0;
    exceptions.model            = replay;
    exceptions.collect_far_full = 0;
    exceptions.far_replayed     = 1;
    foreach (held[index]) exceptions.match(held[index]);
  endtask

  function void apply_register(gob_ref_model replay, gob_register_op_t entry);
    case (entry.kind)
      REG_DIRECTORY: void'(replay.set_directory(entry.first, entry.second, entry.valid));
      REG_BASE:      replay.set_base(entry.first, entry.second);
      default:       replay.mark_stale(entry.first);
    endcase
  endfunction

endclass
