// RAM wrapper unit testbench

module tb_ram;

  localparam int unsigned WATCHDOG = 200000;

  logic              clk;
  logic              rst_n;
  logic              start;
  logic        [3:0] done;
  int unsigned       errors[4];
  int unsigned       cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL tb_ram: watchdog at cycle %0d", cycle);
    end
  end

  // One port, no mask
  tb_ram_case #(
      .NAME ("plain"),
      .DEPTH(64),
      .WIDTH(32),
      .LANES(1),
      .READ2(1'b0)
  ) u_plain (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Banked second port, four lanes
  tb_ram_case #(
      .NAME    ("banked"),
      .DEPTH   (64),
      .WIDTH   (48),
      .LANES   (4),
      .READ2   (1'b1),
      .SUBBANKS(4)
  ) u_banked (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Unbanked second port, two lanes
  tb_ram_case #(
      .NAME    ("unbanked"),
      .DEPTH   (40),
      .WIDTH   (16),
      .LANES   (2),
      .READ2   (1'b1),
      .SUBBANKS(1)
  ) u_unbanked (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Over 4,096 bits, so the macro build tiles it
  tb_ram_case #(
      .NAME    ("large"),
      .DEPTH   (256),
      .WIDTH   (96),
      .LANES   (4),
      .READ2   (1'b1),
      .SUBBANKS(2),
      .CYCLES  (10000)
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int unsigned total;
    cycle = 0;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    wait (done == 4'b1111);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) begin
      $display("PASS tb_ram");
    end else begin
      $display("FAIL tb_ram: %0d errors", total);
    end
    $finish;
  end

endmodule
