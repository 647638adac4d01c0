// Book state checks

module gob_snap_chk
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       valid_s12,
    input gob_state_e state_s12,
    input logic       state_changed_s12,

    input logic       ctl_req,
    input logic       ctl_mark_stale,
    input gob_state_e ctl_state,
    input logic       ctl_ack
);

  // Change a state only to STALE
  a_change_to_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_changed_s12 |-> (state_s12 == ST_STALE));

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s12 |-> !$isunknown(
      {state_s12, state_changed_s12}
  ));

  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctl_ack));

  // Answer each request once
  a_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ack |-> ctl_req);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ack |=> !ctl_ack);

  // Report STALE after a stale command
  a_stale_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_ack && ctl_mark_stale |-> (ctl_state == ST_STALE));

endmodule
