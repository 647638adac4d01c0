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
    input logic                        overflow,
    input logic                        far_levels,
    input logic                        far_rd,
    input logic                        far_wr,
    input logic                        far_full,
    input logic                        rd_level_s10,
    input logic                        rd_far_s10,
    input logic                        level_write,
    input logic                        eng_write,
    input logic                        eng_read,
    input logic                        eng_fill,
    input logic                        fill_gnt,
    input logic                        rmw_op,
    input logic                        change_kept,
    input logic                        lane_forward,
    input gob_level_t                  lane_level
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

  // Write a level only to a store that was read for it
  a_level_write_read :
  assert property (@(posedge clk) disable iff (!rst_n) level_write |-> $past(rd_level_s10));

  a_far_write_read :
  assert property (@(posedge clk) disable iff (!rst_n) far_wr |-> $past(rd_far_s10));

  a_far_full_write :
  assert property (@(posedge clk) disable iff (!rst_n) far_full |-> far_wr);

  // No far traffic in the no-far build
  a_no_far :
  assert property (@(posedge clk) disable iff (!rst_n) !far_levels |-> !far_rd && !far_wr);

  // Engine rows never share a cycle with a level operation
  a_engine_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) eng_write |-> !level_write && !far_wr);

  a_engine_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) eng_read |-> !read_op);

  // Grant every fill read, which never meets a refill or the engine's own row
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) eng_fill |-> !refill_req);

  a_fill_granted :
  assert property (@(posedge clk) disable iff (!rst_n) eng_fill |-> fill_gnt);

  a_fill_other_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_fill && eng_read |-> read_addr[LVL_ADDR_W-1:RROW_LSB] != refill_addr[LVL_ADDR_W-1:RROW_LSB]);

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, read_op, refill_gnt, level_valid, overflow, far_rd, far_wr, eng_write}
  ));

  // Forward by ring position only the empty level of a side whose window was placed again
  a_lane_empty :
  assert property (@(posedge clk) disable iff (!rst_n) lane_forward |-> lane_level == '0);
  c_lane_forward :
  cover property (@(posedge clk) disable iff (!rst_n) lane_forward);

  // Match the change prepared in S9 with the slot in S10
  a_change_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_op |-> change_kept);

endmodule
