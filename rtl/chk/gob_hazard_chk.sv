// Issue and select checks

module gob_hazard_chk
  import gob_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_done,
    input logic                         evt_valid,
    input gob_event_t                   evt_beat,
    input logic                         beat_accept,
    input logic                         replace_accept,
    input logic                         accept_next,
    input logic                         steal,
    input logic                         steal_placed,
    input logic                         add_planned,
    input logic                         issue_valid,
    input gob_slot_kind_e               issue_kind,
    input logic                         issue_replay,
    input gob_engine_e                  issue_engine,
    input gob_eng_cmd_t                 issue_eng,
    input gob_event_t                   issue_evt,
    input logic                         older_valid,
    input gob_slot_kind_e               older_kind,
    input gob_event_t                   older_evt,
    input logic           [        3:0] ord_fwd_sel,
    input logic           [        2:0] lvl_fwd_sel,
    input logic           [        2:0] side_older,
    input logic                         s4_valid,
    input logic                         s4_parked,
    input logic           [ENGINES-1:0] eng_req,
    input gob_eng_cmd_t                 eng_cmd         [ENGINES],
    input logic           [ENGINES-1:0] eng_gnt,
    input logic                         stall_replace,
    input logic                         stall_engine,
    input logic                         stall_replay,
    input logic                         stall_park_full,
    input logic                         stall_clear_wait,
    input logic                         clear_wait,
    input logic                         clear_wait_new,
    input logic                         clear_held,
    input gob_event_t                   clear_held_evt,
    input logic                         clear_hold_go
);

  localparam int unsigned ENGINE_GAP = 19;
  localparam int unsigned ENGINE_WAIT = ENGINES * ENGINE_GAP;

  logic [7:0] since_grant_q;
  logic [7:0] waiting_q[ENGINES];

  logic replace_add_due;

  assign replace_add_due = older_valid && older_kind == SLOT_EVENT && older_evt.etype == EV_REPLACE;

  // Issue an accepted beat at once, unless it is a CLEAR that found no free queue
  a_event_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (evt_valid && !clear_wait_new) |-> issue_valid && issue_kind == SLOT_EVENT && !issue_replay
                  && issue_evt == evt_beat);

  // Take no beat while a CLEAR waits, and issue the CLEAR itself when it goes
  a_no_beat_behind_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (clear_held || (evt_valid && clear_wait_new)) |-> !beat_accept);

  a_waiting_clear_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_hold_go |-> issue_valid && issue_kind == SLOT_EVENT && !issue_replay
                      && issue_evt.etype == EV_CLEAR
                      && issue_evt == (clear_held ? clear_held_evt : evt_beat));

  // Count a CLEAR wait only where a CLEAR waited
  a_clear_wait_counted :
  assert property (@(posedge clk) disable iff (!rst_n) stall_clear_wait |-> $past(clear_wait));

  c_clear_waits :
  cover property (@(posedge clk) disable iff (!rst_n) clear_held);

  // Take no beat in a cycle that a stall cause holds
  a_no_beat_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stall_replace || stall_engine || stall_replay || stall_park_full || stall_clear_wait)
    |-> !beat_accept);

  a_one_stall_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {stall_engine, stall_replay, stall_park_full, stall_clear_wait}
  ));

  // Grant one requesting engine, only with its slot in s[1]
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      eng_gnt
  ) && (eng_gnt & ~eng_req) == '0);

  a_gnt_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|eng_gnt) == (issue_valid && issue_kind == SLOT_ENGINE));

  a_gnt_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    |eng_gnt |-> eng_gnt[issue_engine] && issue_eng == eng_cmd[issue_engine]);

  // Give every empty slot to a requesting engine
  a_idle_to_engine :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && (|eng_req) |-> issue_valid);

  // Grant within the reserved pattern and in turn
  always_ff @(posedge clk) begin
    if (!rst_n || !(|eng_req) || (|eng_gnt)) begin
      since_grant_q <= '0;
    end else if (since_grant_q != '1) begin
      since_grant_q <= since_grant_q + 1'b1;
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (!rst_n || !eng_req[e] || eng_gnt[e]) begin
        waiting_q[e] <= '0;
      end else if (waiting_q[e] != '1) begin
        waiting_q[e] <= waiting_q[e] + 1'b1;
      end
    end
  end

  a_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(since_grant_q) < ENGINE_GAP);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    gob_eng_cmd_t cmd;
    gob_eng_cmd_t cmd_q;

    assign cmd = eng_cmd[e];

    // Keep the last command in a register of this engine, because Verilator gives $past of a
    // signal declared in a generate loop the value of another iteration
    always_ff @(posedge clk) begin
      cmd_q <= cmd;
    end

    a_engine_turn :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(waiting_q[e]) < ENGINE_WAIT);

    // Hold a request and its command until the grant
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_req[e] && !eng_gnt[e] |=> eng_req[e] && cmd == cmd_q);
  end

  // Keep a parked slot out of S4
  a_parked_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) s4_parked |-> !s4_valid);

  // Follow every REPLACE with its second slot
  a_replace_add_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    replace_add_due |-> issue_valid && issue_kind == SLOT_REPLACE_ADD && issue_evt == older_evt);

  // Keep the REPLACE_ADD cycle free of beats
  a_replace_blocks_next :
  assert property (@(posedge clk) disable iff (!rst_n) replace_accept |-> !accept_next);

  a_no_beat_on_replace_add :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_valid && replace_add_due));

  // Leave a slot placed for a register read without a beat, replay or waiting CLEAR
  a_steal_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    steal_placed |-> !accept_next ##2 (!issue_valid || issue_kind == SLOT_ENGINE));

  // Place a requested steal unless the second slot of a REPLACE is due
  a_steal_placed :
  assert property (@(posedge clk) disable iff (!rst_n) steal && !add_planned |-> steal_placed);

  a_steal_asked :
  assert property (@(posedge clk) disable iff (!rst_n) steal_placed |-> steal);

  // Take no beat before the walk ends
  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !accept_next && !evt_valid);

  // Keep the level select one-hot
  a_lvl_fwd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lvl_fwd_sel));

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        issue_valid,
        accept_next,
        steal_placed,
        add_planned,
        ord_fwd_sel,
        lvl_fwd_sel,
        side_older,
        eng_gnt,
        stall_replace,
        stall_engine,
        stall_replay,
        stall_park_full,
        stall_clear_wait
      }
  ));

  // Count a stall only after a REPLACE handshake
  a_stall_replace :
  assert property (@(posedge clk) disable iff (!rst_n) stall_replace |-> $past(replace_accept));

endmodule
