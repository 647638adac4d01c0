// RAM wrapper port rules

module gob_ram_1r1w_chk #(
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned LANES    = 1,
    parameter  bit          READ2    = 1'b0,
    parameter  int unsigned SUBBANKS = 1,
    localparam int unsigned AW       = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             re,
    input logic [   AW-1:0] raddr,
    input logic             re2,
    input logic [   AW-1:0] raddr2,
    input logic             gnt2,
    input logic             we,
    input logic [   AW-1:0] waddr,
    input logic [LANES-1:0] wmask
);

  // Geometry
  initial begin
    assert (WIDTH % LANES == 0)
    else $error("gob_ram_1r1w: WIDTH %0d is not a multiple of LANES %0d", WIDTH, LANES);
    assert (SUBBANKS == 0 || DEPTH % (SUBBANKS > 0 ? SUBBANKS : 1) == 0)
    else $error("gob_ram_1r1w: DEPTH %0d is not a multiple of SUBBANKS %0d", DEPTH, SUBBANKS);
  end

  // Controls known out of reset
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({re, re2, we}));

  // Addresses known and in range when used
  a_raddr :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> (!$isunknown(
      raddr
  ) && (32'(raddr) < DEPTH)));
  a_raddr2 :
  assert property (@(posedge clk) disable iff (!rst_n) re2 |-> (!$isunknown(
      raddr2
  ) && (32'(raddr2) < DEPTH)));
  a_waddr :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> (!$isunknown(
      {waddr, wmask}
  ) && (32'(waddr) < DEPTH)));

  // Second port only where built, and granted only when asked
  a_read2_built :
  assert property (@(posedge clk) disable iff (!rst_n) !re2 || READ2);
  a_gnt2_asked :
  assert property (@(posedge clk) disable iff (!rst_n) gnt2 |-> re2);

endmodule
