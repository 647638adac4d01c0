// Level store checks

module gob_level_chk
  import gob_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        read_op,
    input logic                        read_side,
    input logic       [LVL_ADDR_W-1:0] read_addr,
    input logic                        refill_req,
    input logic                        refill_side,
    input logic       [LVL_ADDR_W-1:0] refill_addr,
    input logic                        refill_gnt,
    input logic                        level_valid,
    input gob_level_t                  new_level,
    input logic                        overflow
);

  localparam int unsigned RROW_LSB = LVL_ADDR_W - LVL_RROW_W;

  logic same_subbank;

  assign same_subbank = read_op && read_side == refill_side
                     && read_addr[LVL_ADDR_W-1:RROW_LSB] == refill_addr[LVL_ADDR_W-1:RROW_LSB];

  // End the walk once
  a_init_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // Take no level operation or refill during the walk
  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !read_op && !refill_req);

  // Grant a refill unless it meets another row of the read sub-bank
  a_refill_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    refill_req && !(same_subbank && read_addr != refill_addr) |-> refill_gnt);

  a_refill_asked :
  assert property (@(posedge clk) disable iff (!rst_n) refill_gnt |-> refill_req);

  // Store an empty level as zero
  a_empty_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_valid && new_level.count == '0 |-> new_level.qty == '0);

  // Saturate on overflow
  a_overflow_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_valid && overflow |-> new_level.qty == '1 || new_level.count == '1);

  a_overflow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> level_valid);

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, read_op, refill_gnt, level_valid, overflow}
  ));

endmodule
