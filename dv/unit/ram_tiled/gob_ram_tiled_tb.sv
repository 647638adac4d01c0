// Macro-tiled RAM against the behavioural RAM

module gob_ram_tiled_tb;

  localparam int unsigned DEPTH = 512;
  localparam int unsigned WIDTH = 100;
  localparam int unsigned LANES = 4;
  localparam int unsigned SUBBANKS = 4;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             re;
  logic [   AW-1:0] raddr;
  logic             re2;
  logic [   AW-1:0] raddr2;
  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [LANES-1:0] wmask;

  logic [WIDTH-1:0] ref_rdata;
  logic [WIDTH-1:0] ref_rdata2;
  logic             ref_gnt2;
  logic [WIDTH-1:0] dut_rdata  [2];
  logic [WIDTH-1:0] dut_rdata2 [2];
  logic             dut_gnt2   [2];

  always #1 clk = ~clk;

  // Reference: behavioural model
  gob_ram_1r1w #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .LANES   (LANES),
      .READ2   (1'b1),
      .SUBBANKS(SUBBANKS)
  ) u_ref (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (re),
      .raddr (raddr),
      .rdata (ref_rdata),
      .re2   (re2),
      .raddr2(raddr2),
      .gnt2  (ref_gnt2),
      .rdata2(ref_rdata2),
      .we    (we),
      .waddr (waddr),
      .wdata (wdata),
      .wmask (wmask)
  );

  // Tiled forms: banked second port, and a duplicate array
  for (genvar form = 0; form < 2; form++) begin : g_form
    gob_ram_tiled #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .LANES   (LANES),
        .READ2   (1'b1),
        .SUBBANKS(form == 0 ? SUBBANKS : 1)
    ) u_dut (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (re),
        .raddr (raddr),
        .rdata (dut_rdata[form]),
        .re2   (re2),
        .raddr2(raddr2),
        .gnt2  (dut_gnt2[form]),
        .rdata2(dut_rdata2[form]),
        .we    (we),
        .waddr (waddr),
        .wdata (wdata),
        .wmask (wmask)
    );
  end

  int unsigned errors;
  logic [1:0] read_hist;
  logic [1:0] read2_hist;

  initial begin
    errors = 0;
    rst_n = 1'b0;
    {re, re2, we} = '0;
    raddr = '0;
    raddr2 = '0;
    waddr = '0;
    wdata = '0;
    wmask = '0;
    read_hist = '0;
    read2_hist = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Fill every word so that reads compare known data
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(posedge clk);
      we    <= 1'b1;
      waddr <= AW'(addr);
      wdata <= {$urandom, $urandom, $urandom, $urandom};
      wmask <= '1;
    end
    @(posedge clk);
    we <= 1'b0;
    $display("ram_tiled: filled %0d words, running %0d random cycles", DEPTH, CYCLES);

    // Random traffic, the banked form only when the second port is granted by both rules
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      re     <= ($urandom % 4) != 0;
      raddr  <= AW'($urandom);
      re2    <= ($urandom % 2) != 0;
      raddr2 <= AW'($urandom);
      we     <= ($urandom % 2) != 0;
      waddr  <= AW'($urandom % 8);
      wdata  <= {$urandom, $urandom, $urandom, $urandom};
      wmask  <= LANES'($urandom);
    end
    @(posedge clk);
    {re, re2, we} <= '0;
    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("PASS ram_tiled");
    end else begin
      $error("FAIL ram_tiled: %0d mismatches", errors);
    end
    $finish;
  end

  // Compare two cycles after each read
  always @(posedge clk) begin
    if (rst_n) begin
      read_hist  <= {read_hist[0], re};
      read2_hist <= {read2_hist[0], ref_gnt2};
      if (ref_gnt2 != dut_gnt2[0]) begin
        errors++;
        $error("grant differs: reference %0b banked %0b", ref_gnt2, dut_gnt2[0]);
      end
      if (read_hist[1] && (ref_rdata != dut_rdata[0] || ref_rdata != dut_rdata[1])) begin
        errors++;
        $error("read differs: reference %h banked %h duplicate %h", ref_rdata, dut_rdata[0],
               dut_rdata[1]);
      end
      if (read2_hist[1] && (ref_rdata2 != dut_rdata2[0])) begin
        errors++;
        $error("second read differs: reference %h banked %h", ref_rdata2, dut_rdata2[0]);
      end
    end
  end

endmodule
