// Gate-level testbench of the synthesized top

module gob_gate_tb;

  import gob_pkg::*;
  import gob_tb_pkg::*;

  localparam int unsigned CONTROL_W = 8;

  logic                   clk;
  logic   [CONTROL_W-1:0] control;
  longint                 reset_edges;
  longint                 known_since;

  gob_tb_if bus (.clk(clk));

  gob_top dut (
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

  assign control = {
    bus.s_axis_tready,
    bus.m_axis_tvalid,
    bus.s_axil_awready,
    bus.s_axil_wready,
    bus.s_axil_bvalid,
    bus.s_axil_arready,
    bus.s_axil_rvalid,
    bus.irq
  };

  // Record the outputs before any clock edge, to show the run starts from unknown values
  logic [CONTROL_W-1:0] control_at_start;

  initial begin
    #1 control_at_start = control;
    $display("control outputs before the first clock edge: %b", control_at_start);
  end

  // Clock and cycle count, with the reset held from the start
  initial begin
    clk       = 1'b0;
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  // Check the control outputs from the second reset edge on.
  // The netlist starts from unknown values, and the first edge in reset must set every register
  // that drives a control output.
  initial begin
    reset_edges = 0;
    known_since = -1;
    forever begin
      @(posedge clk);
      #1;
      if (bus.rst_n === 1'b0) reset_edges++;
      if (reset_edges >= 2) begin
        if ($isunknown(control)) begin
          tb_finish_fail($sformatf(
                         "control outputs unknown at cycle %0d: tready %b tvalid %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
                         bus.cycle,
                         control[7],
                         control[6],
                         control[5],
                         control[4],
                         control[3],
                         control[2],
                         control[1],
                         control[0]
                         ));
        end
        if (known_since < 0) begin
          known_since = bus.cycle;
          $display("control outputs known from cycle %0d, reset edge %0d", bus.cycle, reset_edges);
        end
      end
    end
  end

  // Cycle watchdog
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    forever begin
      @(posedge clk);
      if (bus.cycle > max_cycles) begin
        tb_finish_fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
      end
    end
  end

  // Progress
  initial begin
    forever begin
      repeat (1000) @(posedge clk);
      $display("progress: cycle %0d", bus.cycle);
    end
  end

  // Run one directed case
  initial begin
    gob_env         env;
    gob_case_runner runner;
    string          case_path;

    if (!$value$plusargs("case=%s", case_path)) tb_finish_fail("no +case=FILE given");
    test_name = {case_path, " (gate level)"};
    env = new(bus, TOPN_PUB, 1'b1);
    $display("test %s: %0d books, window %0d, %0d order entries", test_name, NUM_BOOKS, WIN_TICKS,
             ORD_ENTRIES);
    env.start();
    if (known_since < 0) tb_finish_fail("reset ended with no control output checked");

    runner = new(env);
    runner.run(case_path);

    env.finish_checks();
    if (error_count != 0) tb_finish_fail($sformatf("%0d errors", error_count));
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
