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
  longint             init_timeout    = 20000;
  longint             quiesce_timeout = 100000;

  function new(virtual gob_tb_if vif, int topn_levels);
    this.vif         = vif;
    this.topn_levels = topn_levels;
    model            = new(topn_levels);
    matcher          = new(model);
    latency          = new(model);
    strategy         = new(vif, matcher, latency);
    feed             = new(vif, model, strategy, latency);
    csr              = new(vif);
    exceptions       = new(csr, model);
    feed.trace       = $test$plusargs("trace");
    strategy.trace   = feed.trace;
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
    join_none
    reset_block(4);
    check_build();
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
    exceptions.reset();
  endfunction

  task reset_block(int cycles);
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
        tb_error($sformatf("quiesce: %0d book sides never published, first %s", unsent, first));
        break;
      end
    end
  endtask

  // Register commands, taken after every beat before them has passed
  task set_directory(int unsigned locate, int unsigned book, bit valid);
    drain_pipeline();
    csr.set_directory(locate, book, valid);
    model.set_directory(locate, book, valid);
  endtask

  task set_base(int unsigned book, int unsigned price);
    drain_pipeline();
    csr.set_base(book, price);
    model.set_base(book, price);
  endtask

  task mark_stale(int unsigned book);
    drain_pipeline();
    csr.mark_stale(book);
    model.mark_stale(book);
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
        "EXC_LEVEL_OVERFLOW"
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
    $display("counters: %0d compared", names.size() + 1);
    foreach (names[index]) begin
      string padded;
      padded = names[index];
      while (padded.len() < 20) padded = {padded, " "};
      if (model.counter(names[index]) != 0)
        $display("  %s %0d", padded, model.counter(names[index]));
    end
  endtask

  // End of every test: publish all, then compare views, exceptions and counters
  task finish_checks();
    int    unsent;
    string first;
    strategy.set_ready(100);
    quiesce();
    unsent = matcher.unsent(first);
    if (unsent != 0) tb_error($sformatf("%0d book sides unpublished, first %s", unsent, first));
    if (model.errors != 0) tb_error(model.last_error);
    exceptions.final_check();
    check_counters();
    latency.report();
    $display("updates: %0d received, %0d checked", strategy.received, matcher.checked);
    $display("both-sides events: %0d, bid first checked on the %0d whose book had nothing waiting",
             matcher.both_count, matcher.both_count - matcher.both_excused);
  endtask

endclass
