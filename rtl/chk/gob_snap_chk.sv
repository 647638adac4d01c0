// Book state and rebuild checks

module gob_snap_chk
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      act_s12,
    input logic                      clear_s12,
    input logic                      live_s12,
    input logic                      apply_s12,
    input gob_state_e                before_s12,
    input gob_state_e                state_s12,
    input logic                      state_changed_s12,
    input logic                      quiet_s12,
    input logic       [PARK_Q_W-1:0] queue_s12,

    input logic [PARK_QUEUES-1:0] release_queue,

    input logic              advance,
    input logic [BOOK_W-1:0] advance_book,
    input logic [ EPOCH_W:0] advance_changes,

    input logic         eng_req,
    input gob_eng_cmd_t eng_cmd,
    input logic         eng_gnt,

    input logic       ctl_req,
    input logic       ctl_mark_stale,
    input gob_state_e ctl_state,
    input logic       ctl_rebuild_stale,
    input logic       ctl_ack
);

  localparam int unsigned EPOCH_BUDGET = (2 ** EPOCH_W) - 1;

  logic [PARK_QUEUES-1:0] bound_q;

  // Track the queues that CLEARs have bound
  // Index by the queue only under clear_s12, because the queue field of an idle stage can be
  // unknown after reset and a shift by it would spoil every bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_q <= '0;
    end else begin
      bound_q <= bound_q & ~release_queue;
      if (clear_s12) begin
        bound_q[queue_s12] <= 1'b1;
      end
    end
  end

  // Keep every state legal
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_s12 |-> state_s12 inside {ST_LIVE, ST_BUILDING, ST_STALE});

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) act_s12 |-> !$isunknown(
      {state_s12, state_changed_s12, quiet_s12}
  ));

  a_quiet_building :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_s12 && !clear_s12 |-> quiet_s12 == (state_s12 == ST_BUILDING));

  // Leave the book as it was at its CLEAR, and publish nothing
  a_clear_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_s12 |-> quiet_s12 && state_s12 == before_s12 && !state_changed_s12);

  // Apply the CLEAR with its rebuild's first engine slot
  a_apply_building :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_s12 |-> state_s12 == ST_BUILDING && quiet_s12 && !state_changed_s12);

  // Publish only a change out of BUILDING or into STALE
  a_change_published :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_changed_s12 |-> act_s12 && state_s12 != before_s12 && state_s12 != ST_BUILDING);

  // Enter BUILDING only where a CLEAR is applied
  a_building_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_s12 && state_s12 == ST_BUILDING |-> before_s12 == ST_BUILDING);

  // Reach LIVE only by LIVE on a BUILDING book
  a_live_by_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_s12 && state_s12 == ST_LIVE && before_s12 != ST_LIVE |-> live_s12
        && before_s12 == ST_BUILDING);

  // Bind a free queue, release each bound queue once
  a_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n) clear_s12 |-> !bound_q[queue_s12]);

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (release_queue & ~bound_q) == '0);

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (release_queue & $past(
      release_queue
  )) == '0);

  // Keep every book within its epoch budget
  a_epoch_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance |-> 32'(advance_changes) < EPOCH_BUDGET);

  a_advance_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance));

  a_advance_book_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !$isunknown(advance_book));

  // Hold an engine request and its work until granted
  a_eng_hold :
  assert property (@(posedge clk) disable iff (!rst_n) eng_req && !eng_gnt |=> eng_req && $stable(
      eng_cmd
  ));

  a_eng_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) eng_gnt |-> eng_req);

  a_eng_zero_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_req |-> eng_cmd.lvl_we && eng_cmd.lvl_zero && !eng_cmd.lvl_re && !eng_cmd.side_re
        && !eng_cmd.side_we && !eng_cmd.pull_merge);

  // Answer each request once
  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctl_ack));

  a_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ack |-> ctl_req);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ack |=> !ctl_ack);

  // Report STALE, or the rebuild's flag, after a stale command
  a_stale_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_ack && ctl_mark_stale |-> (ctl_state == ST_STALE)
        || (ctl_state == ST_BUILDING && ctl_rebuild_stale));

endmodule
