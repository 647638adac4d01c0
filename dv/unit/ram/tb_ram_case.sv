// RAM wrapper case against a model

module tb_ram_case #(
    parameter string       NAME     = "ram",
    parameter int unsigned DEPTH    = 64,
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned LANES    = 1,
    parameter bit          READ2    = 1'b0,
    parameter int unsigned SUBBANKS = 1,
    parameter int unsigned CYCLES   = 20000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LANE_W = WIDTH / LANES;
  localparam int unsigned SB_W = (SUBBANKS > 1) ? $clog2(SUBBANKS) : 1;

  logic             re;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic             re2;
  logic [   AW-1:0] raddr2;
  logic             gnt2;
  logic [WIDTH-1:0] rdata2;
  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [LANES-1:0] wmask;

  gob_ram_1r1w #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .LANES   (LANES),
      .READ2   (READ2),
      .SUBBANKS(SUBBANKS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (re),
      .raddr (raddr),
      .rdata (rdata),
      .re2   (re2),
      .raddr2(raddr2),
      .gnt2  (gnt2),
      .rdata2(rdata2),
      .we    (we),
      .waddr (waddr),
      .wdata (wdata),
      .wmask (wmask)
  );

  // Model and the expected read data two cycles out
  logic        [WIDTH-1:0] model              [DEPTH];
  logic        [WIDTH-1:0] expect_main        [    2];
  bit                      expect_main_valid  [    2];
  logic        [WIDTH-1:0] expect_second      [    2];
  bit                      expect_second_valid[    2];
  int unsigned             reads;
  int unsigned             old_word_reads;
  int unsigned             granted_with_main;
  int unsigned             refused;
  int unsigned             masked_writes;

  task automatic fail(input string message);
    errors++;
    $error("%s: %s", NAME, message);
  endtask

  function automatic logic [AW-1:0] random_address(input logic [AW-1:0] near);
    if ($urandom_range(3) == 0) begin
      return near;
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) begin
      word[chunk+:32] = $urandom;
    end
    return word;
  endfunction

  task automatic idle_ports();
    re     = 1'b0;
    raddr  = '0;
    re2    = 1'b0;
    raddr2 = '0;
    we     = 1'b0;
    waddr  = '0;
    wdata  = '0;
    wmask  = '0;
  endtask

  // Compare, then update the model with this cycle's write
  always @(posedge clk) begin
    if (rst_n) begin
      bit want_gnt2;
      if (expect_main_valid[1] && rdata !== expect_main[1]) begin
        fail($sformatf("rdata %h, expected %h", rdata, expect_main[1]));
      end
      if (expect_second_valid[1] && rdata2 !== expect_second[1]) begin
        fail($sformatf("rdata2 %h, expected %h", rdata2, expect_second[1]));
      end

      if (!READ2) begin
        want_gnt2 = 1'b0;
      end else if (SUBBANKS <= 1) begin
        want_gnt2 = re2 && !re;
      end else begin
        want_gnt2 = re2 && (!re || raddr[AW-1-:SB_W] != raddr2[AW-1-:SB_W]);
      end
      if (gnt2 !== want_gnt2) begin
        fail($sformatf(
             "gnt2 %b, expected %b (re %b raddr %0d raddr2 %0d)", gnt2, want_gnt2, re, raddr, raddr2
             ));
      end
      if (re2 && !want_gnt2) begin
        refused++;
      end
      if (want_gnt2 && re) begin
        granted_with_main++;
      end

      expect_main[1]         <= expect_main[0];
      expect_main_valid[1]   <= expect_main_valid[0];
      expect_second[1]       <= expect_second[0];
      expect_second_valid[1] <= expect_second_valid[0];
      expect_main[0]         <= model[raddr];
      expect_main_valid[0]   <= re;
      expect_second[0]       <= model[raddr2];
      expect_second_valid[0] <= want_gnt2;
      if (re) begin
        reads++;
        if (we && waddr == raddr) begin
          old_word_reads++;
        end
      end

      if (we) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (wmask[lane]) begin
            model[waddr][lane*LANE_W+:LANE_W] = wdata[lane*LANE_W+:LANE_W];
          end
        end
        if (wmask != '1) begin
          masked_writes++;
        end
      end
    end else begin
      expect_main_valid   = '{default: 1'b0};
      expect_second_valid = '{default: 1'b0};
    end
  end

  initial begin
    logic [AW-1:0] address;
    errors            = 0;
    reads             = 0;
    old_word_reads    = 0;
    granted_with_main = 0;
    refused           = 0;
    masked_writes     = 0;
    done              = 1'b0;
    idle_ports();
    wait (start);
    @(negedge clk);

    // Write every word whole
    $display("%s: writing %0d words", NAME, DEPTH);
    for (int unsigned word = 0; word < DEPTH; word++) begin
      we    = 1'b1;
      waddr = AW'(word);
      wdata = random_word();
      wmask = '1;
      @(negedge clk);
    end
    idle_ports();
    @(negedge clk);

    // Read a word in its write cycle, then in the next cycle
    $display("%s: read during write", NAME);
    for (int unsigned trial = 0; trial < 16; trial++) begin
      address = AW'($urandom_range(DEPTH - 1));
      we    = 1'b1;
      waddr = address;
      wdata = random_word();
      wmask = '1;
      re    = 1'b1;
      raddr = address;
      @(negedge clk);
      idle_ports();
      re    = 1'b1;
      raddr = address;
      @(negedge clk);
      idle_ports();
      repeat (2) @(negedge clk);
    end

    // Random traffic with masked writes and second-port requests
    $display("%s: %0d random cycles", NAME, CYCLES);
    for (int unsigned step = 0; step < CYCLES; step++) begin
      re     = ($urandom_range(9) < 7);
      raddr  = random_address(waddr);
      re2    = READ2 && ($urandom_range(1) == 0);
      raddr2 = ($urandom_range(1) == 0) ? raddr : random_address(raddr);
      we     = ($urandom_range(1) == 0);
      waddr  = random_address(raddr);
      wdata  = random_word();
      wmask  = LANES'($urandom);
      @(negedge clk);
    end
    idle_ports();
    repeat (4) @(negedge clk);

    // Every rule was exercised
    if (old_word_reads == 0) fail("no read met a write to its word");
    if (LANES > 1 && masked_writes == 0) fail("no masked write");
    if (READ2 && refused == 0) fail("the second port was never refused");
    if (READ2 && SUBBANKS > 1 && granted_with_main == 0) begin
      fail("the second port was never granted beside the main read");
    end
    $display("%s: %0d reads, %0d in a write cycle, %0d masked writes", NAME, reads, old_word_reads,
             masked_writes);
    $display("%s: second port %0d refused, %0d granted beside the main read", NAME, refused,
             granted_with_main);
    done = 1'b1;
  end

endmodule
