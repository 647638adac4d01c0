// Issue and select checks

module gob_hazard_chk
  import gob_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic                 evt_valid,
    input gob_event_t           evt_beat,
    input logic                 replace_accept,
    input logic                 accept_next,
    input logic                 issue_valid,
    input gob_slot_kind_e       issue_kind,
    input gob_event_t           issue_evt,
    input logic                 older_valid,
    input gob_slot_kind_e       older_kind,
    input gob_event_t           older_evt,
    input logic           [3:0] ord_fwd_sel,
    input logic           [2:0] lvl_fwd_sel,
    input logic           [2:0] side_older,
    input logic                 stall_replace
);

  logic replace_add_due;

  assign replace_add_due = older_valid && older_kind == SLOT_EVENT && older_evt.etype == EV_REPLACE;

  // Issue an accepted beat at once
  a_event_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid |-> issue_valid && issue_kind == SLOT_EVENT && issue_evt == evt_beat);

  // Follow every REPLACE with its second slot
  a_replace_add_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    replace_add_due |-> issue_valid && issue_kind == SLOT_REPLACE_ADD && issue_evt == older_evt);

  // Keep the REPLACE_ADD cycle free of beats
  a_replace_blocks_next :
  assert property (@(posedge clk) disable iff (!rst_n) replace_accept |-> !accept_next);

  a_no_beat_on_replace_add :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_valid && replace_add_due));

  // Take no beat before the walk ends
  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !accept_next && !evt_valid);

  // Keep the level select one-hot
  a_lvl_fwd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lvl_fwd_sel));

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {issue_valid, accept_next, ord_fwd_sel, lvl_fwd_sel, side_older, stall_replace}
  ));

  // Count a stall only after a REPLACE handshake
  a_stall_replace :
  assert property (@(posedge clk) disable iff (!rst_n) stall_replace |-> $past(replace_accept));

endmodule
