// Gairdner-OBE top-level testbench

module tb #(
    parameter int unsigned TOPN_LEVELS = gob_pkg::TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
);

  import gob_pkg::*;
  import gob_tb_pkg::*;

  logic clk;

  gob_tb_if bus (.clk(clk));

  gob_top #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) dut (
      .clk           (clk),
      .rst_n         (bus.rst_n),
      .s_axis_tvalid (bus.s_axis_tvalid),
      .s_axis_tready (bus.s_axis_tready),
      .s_axis_tdata  (bus.s_axis_tdata),
      .m_axis_tvalid (bus.m_axis_tvalid),
      .m_axis_tready (bus.m_axis_tready),
      .m_axis_tdata  (bus.m_axis_tdata),
      .m_axis_tlast  (bus.m_axis_tlast),
      .s_axil_awvalid(bus.s_axil_awvalid),
      .s_axil_awready(bus.s_axil_awready),
      .s_axil_awaddr (bus.s_axil_awaddr),
      .s_axil_awprot (bus.s_axil_awprot),
      .s_axil_wvalid (bus.s_axil_wvalid),
      .s_axil_wready (bus.s_axil_wready),
      .s_axil_wdata  (bus.s_axil_wdata),
      .s_axil_wstrb  (bus.s_axil_wstrb),
      .s_axil_bvalid (bus.s_axil_bvalid),
      .s_axil_bready (bus.s_axil_bready),
      .s_axil_bresp  (bus.s_axil_bresp),
      .s_axil_arvalid(bus.s_axil_arvalid),
      .s_axil_arready(bus.s_axil_arready),
      .s_axil_araddr (bus.s_axil_araddr),
      .s_axil_arprot (bus.s_axil_arprot),
      .s_axil_rvalid (bus.s_axil_rvalid),
      .s_axil_rready (bus.s_axil_rready),
      .s_axil_rdata  (bus.s_axil_rdata),
      .s_axil_rresp  (bus.s_axil_rresp),
      .irq           (bus.irq)
  );

  // Time every recentering from its claim of the book
  if (FAR_LEVELS) begin : g_rc_timer
    gob_rc_timer u_rc_timer (
        .clk          (clk),
        .rst_n        (bus.rst_n),
        .claim_req    (dut.claim_bus.claim_req),
        .claim_book   (dut.claim_bus.claim_book),
        .claim_gnt    (dut.claim_bus.claim_gnt),
        .claim_queue  (dut.claim_bus.claim_queue),
        .release_queue(dut.claim_bus.release_queue),
        .trig_wait    (dut.stat_bus.trig_wait),
        .slide_done   (dut.stat_bus.slide_done),
        .jump_done    (dut.stat_bus.jump_done),
        .rc_cycles    (dut.stat_bus.rc_cycles)
    );
  end

  // Clock and cycle count
  initial begin
    clk       = 1'b0;
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  function automatic void assertion_fail();
    tb_finish_fail(
        $sformatf(
        "%0d failed assertions or errors reported, the first named above", gob_assert_failures()));
  endfunction

  // Cycle watchdog
  longint max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    forever begin
      @(posedge clk);
      if (bus.cycle > max_cycles) begin
        tb_finish_fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
      end
    end
  end

  // Bound assertions
  initial begin
    int assertions;
    assertions = gob_assert_count();
    if (gob_assert_watch() == 0) begin
      $display("assertions: no error callback, so only the simulator's exit status reports them");
    end else if (assertions >= 0) begin
      $display("assertions: %0d bound, every failure ends the test", assertions);
    end
    forever begin
      @(posedge clk);
      if (gob_assert_failures() != 0) assertion_fail();
    end
  end

  // Progress
  initial begin
    forever begin
      repeat (50000) @(posedge clk);
      $display("progress: cycle %0d", bus.cycle);
    end
  end

  // Test selection
  initial begin
    gob_env           env;
    gob_case_runner   runner;
    gob_tests         tests;
    gob_rc_tests      rc_tests;
    gob_refill_tests  refill_tests;
    gob_checker_tests checker_tests;
    gob_probe_tests   probe_tests;
    gob_read_tests    read_tests;
    gob_short_tests   short_tests;
    gob_above_tests   above_tests;
    gob_churn_tests   churn_tests;
    bit               known;
    string            test;
    string            case_path;
    int               events;
    int               books;
    int               ready;

    if (!$value$plusargs("test=%s", test)) test = "case";
    if ($value$plusargs("case=%s", case_path)) test = "case";
    if (!$value$plusargs("events=%d", events)) events = 20000;
    if (!$value$plusargs("books=%d", books)) books = 64;
    if (!$value$plusargs("ready=%d", ready)) ready = 80;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    test_name = (test == "case") ? case_path : test;
    if (TOPN_LEVELS != TOPN_PUB) test_name = {test_name, " (top of book)"};
    if (!FAR_LEVELS) test_name = {test_name, " (no far store)"};

    // Keep the book count inside the build
    if (books > NUM_BOOKS) begin
      $display("books: %0d asked, %0d in this build", books, NUM_BOOKS);
      books = NUM_BOOKS;
    end

    env = new(bus, TOPN_LEVELS, FAR_LEVELS);
    $display("test %s: %0d books, window %0d, %0d order entries, %0d locates, %0d published levels",
             test_name, NUM_BOOKS, WIN_TICKS, ORD_ENTRIES, DIR_LOCATES, TOPN_LEVELS);
    env.start();

    // Check the direct-path latency in any test, as the random tests do
    if ($test$plusargs("latency_check")) begin
      env.latency.enforce       = 1;
      env.feed.drain_after_both = 1;
    end

    case (test)
      "case": begin
        if (case_path.len() == 0) tb_finish_fail("no +case=FILE given");
        runner = new(env);
        runner.run(case_path);
      end
      "random": begin
        tests = new(env);
        tests.run_random(events, books);
      end
      "hold": begin
        tests = new(env);
        tests.run_hold(events, books);
      end
      "latency": begin
        tests = new(env);
        tests.run_latency(4);
      end
      "throughput": begin
        tests = new(env);
        tests.run_throughput(events, ready);
      end
      "fill": begin
        tests = new(env);
        tests.run_fill();
      end
      "refill": begin
        refill_tests = new(env);
        refill_tests.run_refill(events, books);
      end
      "csr_meet": begin
        probe_tests = new(env);
        probe_tests.run_csr_meet(events);
      end
      "read_bound": begin
        read_tests = new(env);
        read_tests.run_read_bound();
      end
      "short_random": begin
        short_tests = new(env);
        short_tests.run_short_random(events, books);
      end
      "above_random": begin
        above_tests = new(env);
        above_tests.run_above_random(events, books);
      end
      "dir_churn": begin
        churn_tests = new(env);
        churn_tests.run_dir_churn(events, books);
      end
      "checker": begin
        checker_tests = new();
        checker_tests.run();
      end
      default: begin
        rc_tests = new(env);
        rc_tests.run(test, events, books, known);
        if (!known) tb_finish_fail({"unknown test ", test});
      end
    endcase

    env.finish_checks();
    if (error_count != 0) tb_finish_fail($sformatf("%0d errors", error_count));
    if (gob_assert_failures() != 0) assertion_fail();
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
