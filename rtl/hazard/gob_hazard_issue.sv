// Issue plan, engine grants and the issue mux

module gob_hazard_issue
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    gob_evt_if.hazard evt,
    gob_eng_if.hazard eng,

    // REPLACE in s[2] and the queue state
    input logic                      older_replace,
    input logic                      older_replay,
    input logic       [PARK_Q_W-1:0] older_queue,
    input gob_event_t                older_evt,
    input logic       [PARK_Q_W-1:0] clear_queue,
    input logic                      clear_free_any,
    input logic       [PARK_Q_W-1:0] clear_free_queue,
    input logic                      park_room,

    // A CLEAR that found no free queue waits here, and goes when one is free
    output logic clear_hold_go,
    output logic clear_held,

    // Prefetched replay entries
    input  logic       [         2:0] replay_count,
    input  gob_event_t                replay_evt,
    input  logic       [PARK_Q_W-1:0] replay_queue,
    input  logic       [  BOOK_W-1:0] replay_book,
    input  logic       [         1:0] replay_is_replace,
    output logic                      replay_pop,

    output gob_slot_t issue_slot,

    // Cycles with s_axis_tready low, by cause
    output logic stall_replace,
    output logic stall_engine,
    output logic stall_replay,
    output logic stall_park_full,
    output logic stall_clear_wait
);

  localparam int unsigned RESERVE_EVERY = 16;
  localparam int unsigned RESERVE_W = $clog2(RESERVE_EVERY);
  localparam int unsigned ENGINE_W = $clog2(ENGINES);

  typedef enum logic [2:0] {
    PLAN_OPEN,
    PLAN_ADD,
    PLAN_ENGINE,
    PLAN_REPLAY,
    PLAN_STEAL
  } gob_plan_e;

  gob_plan_e                    plan_now_q;
  gob_plan_e                    plan_next_q;
  gob_plan_e                    plan;
  logic         [RESERVE_W-1:0] reserve_q;
  logic                         input_owed_q;
  logic                         engine_wants;
  logic                         replay_taken;
  logic                         next_replace;
  logic                         add_due;
  logic                         replay_ok;
  logic                         replay_ready;
  logic                         replay_second;

  logic                         wait_new_q;
  logic                         hold_q;
  gob_event_t                   hold_evt_q;
  logic                         held;
  gob_event_t                   held_evt;
  logic                         clear_wait;
  logic                         slot_open;
  logic                         hold_go;
  logic                         beat_go;

  logic                         add_req;
  logic                         replay_req;
  logic                         engine_req;
  logic         [ ENGINE_W-1:0] engine_turn_q;
  logic         [ ENGINE_W-1:0] engine_pick;
  logic                         engine_found;
  logic         [  ENGINES-1:0] gnt;
  logic         [  ENGINES-1:0] engine_request;
  gob_eng_cmd_t                 engine_cmd;

  logic                         stall_replace_q;
  logic                         stall_engine_q;
  logic                         stall_replay_q;
  logic                         stall_park_full_q;
  logic                         stall_clear_wait_q;

  // Take requests of the engines this build has
  if (FAR_LEVELS) begin : g_far_engines
    assign engine_request = eng.req;
    assign engine_cmd     = eng.cmd[engine_pick];
  end else begin : g_snap_engine
    always_comb begin
      engine_request           = '0;
      engine_request[ENG_SNAP] = eng.req[ENG_SNAP];
    end
    assign engine_cmd = eng.cmd[ENG_SNAP];
  end

  assign engine_wants = init_done && (|engine_request);

  // Plan the slot two cycles ahead
  // The entry that the next slot replays is known now, so a replayed REPLACE books its second
  // slot here as a new one does. A register read refused too long takes the slot ahead of the
  // engines and the replays, because a replay reads its book's base. Only the second slot of a
  // REPLACE goes first, and it reads no directory row.
  always_comb begin
    replay_ready = replay_count != 0;
    replay_second = replay_count > 1;
    replay_taken = plan_now_q == PLAN_REPLAY && replay_ready;
    next_replace = plan_next_q == PLAN_REPLAY
                && (replay_taken ? replay_second && replay_is_replace[1]
                                 : replay_ready && replay_is_replace[0]);
    add_due = evt.replace_accept || next_replace;
    replay_ok    = !input_owed_q
                && (32'(replay_count) > 32'(replay_taken) + 32'(plan_next_q == PLAN_REPLAY));
    if (add_due) begin
      plan = PLAN_ADD;
    end else if (evt.steal) begin
      plan = PLAN_STEAL;
    end else if (engine_wants && reserve_q == RESERVE_W'(RESERVE_EVERY - 1)) begin
      plan = PLAN_ENGINE;
    end else if (replay_ok) begin
      plan = PLAN_REPLAY;
    end else begin
      plan = PLAN_OPEN;
    end
  end

  // Hold a CLEAR that finds no free queue in the input stage, with tready low behind it
  // The wait is known from the handshake itself, so the beat behind the CLEAR is never taken
  // into a slot that the CLEAR has not yet used.
  assign held       = hold_q || (evt.valid && wait_new_q);
  assign held_evt   = hold_q ? hold_evt_q : evt.evt;
  assign clear_wait = held || (evt.clear_accept && !clear_free_any);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_new_q <= 1'b0;
      hold_q     <= 1'b0;
    end else begin
      wait_new_q <= evt.clear_accept && !clear_free_any;
      hold_q     <= held && !hold_go;
    end
  end

  always_ff @(posedge clk) begin
    if (held) begin
      hold_evt_q <= held_evt;
    end
  end

  assign clear_hold_go         = hold_go;
  assign clear_held            = hold_q;

  // Keep the held CLEAR's directory entry until its slot reads it
  assign evt.clear_wait        = held;
  assign evt.clear_wait_locate = held_evt.locate;

  assign evt.accept_next       = init_done && plan == PLAN_OPEN && park_room && !clear_wait;
  assign evt.steal_placed      = plan == PLAN_STEAL;
  assign evt.add_planned       = plan == PLAN_ADD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_now_q   <= PLAN_OPEN;
      plan_next_q  <= PLAN_OPEN;
      reserve_q    <= '0;
      input_owed_q <= 1'b0;
    end else begin
      plan_now_q  <= plan_next_q;
      plan_next_q <= plan;
      if (!engine_wants || plan == PLAN_ENGINE) begin
        reserve_q <= '0;
      end else if (reserve_q != RESERVE_W'(RESERVE_EVERY - 1)) begin
        reserve_q <= reserve_q + 1'b1;
      end
      if (plan == PLAN_REPLAY) begin
        input_owed_q <= 1'b1;
      end else if (plan == PLAN_OPEN) begin
        input_owed_q <= 1'b0;
      end
    end
  end

  // Pick the next requesting engine in turn
  always_comb begin
    engine_pick  = engine_turn_q;
    engine_found = 1'b0;
    for (int unsigned step = 0; step < ENGINES; step++) begin
      if (!engine_found && engine_request[engine_turn_q+ENGINE_W'(step)]) begin
        engine_pick  = engine_turn_q + ENGINE_W'(step);
        engine_found = 1'b1;
      end
    end
  end

  // Choose the source: REPLACE_ADD, reserved engine slot, replay, waiting CLEAR, beat, then
  // any engine
  // A slot left for a register read takes no waiting CLEAR, because the CLEAR would read the
  // directory. Engine slots read neither the directory nor the bases, so they may still use it.
  always_comb begin
    add_req = older_replace;
    replay_req = !add_req && plan_now_q == PLAN_REPLAY && replay_ready;
    slot_open = !add_req && !replay_req && !(engine_wants && plan_now_q == PLAN_ENGINE)
             && plan_now_q != PLAN_STEAL;
    hold_go = held && clear_free_any && slot_open;
    beat_go = evt.valid && !wait_new_q;
    engine_req = !add_req && engine_wants
              && (plan_now_q == PLAN_ENGINE || (!replay_req && !hold_go && !beat_go));

    issue_slot = '0;
    gnt = '0;
    if (add_req) begin
      issue_slot.valid      = 1'b1;
      issue_slot.kind       = SLOT_REPLACE_ADD;
      issue_slot.replay     = older_replay;
      issue_slot.park_queue = older_queue;
      issue_slot.evt        = older_evt;
    end else if (engine_req) begin
      issue_slot.valid  = 1'b1;
      issue_slot.kind   = SLOT_ENGINE;
      issue_slot.engine = gob_engine_e'(engine_pick);
      issue_slot.eng    = engine_cmd;
      gnt[engine_pick]  = 1'b1;
    end else if (replay_req) begin
      // Carry the book of the queue, because a replay must not resolve its locate again
      issue_slot.valid      = 1'b1;
      issue_slot.kind       = SLOT_EVENT;
      issue_slot.replay     = 1'b1;
      issue_slot.park_queue = replay_queue;
      issue_slot.evt        = replay_evt;
      issue_slot.tracked    = 1'b1;
      issue_slot.book       = replay_book;
    end else if (hold_go) begin
      issue_slot.valid      = 1'b1;
      issue_slot.kind       = SLOT_EVENT;
      issue_slot.park_queue = clear_free_queue;
      issue_slot.evt        = held_evt;
    end else if (beat_go) begin
      issue_slot.valid = 1'b1;
      issue_slot.kind  = SLOT_EVENT;
      issue_slot.evt   = evt.evt;
      if (evt.evt.etype == EV_CLEAR) begin
        issue_slot.park_queue = clear_queue;
      end
    end
  end

  assign replay_pop = replay_req;
  assign eng.gnt    = gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_turn_q <= '0;
    end else if (|gnt) begin
      engine_turn_q <= engine_pick + 1'b1;
    end
  end

  // Count each cycle of low tready by the cause that planned it
  // The second slot of a replayed REPLACE counts as a replay stall.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_replace_q    <= 1'b0;
      stall_engine_q     <= 1'b0;
      stall_replay_q     <= 1'b0;
      stall_park_full_q  <= 1'b0;
      stall_clear_wait_q <= 1'b0;
    end else begin
      stall_replace_q <= init_done && evt.replace_accept;
      stall_engine_q <= init_done && plan == PLAN_ENGINE;
      stall_replay_q     <= init_done && !evt.replace_accept
                         && (plan == PLAN_REPLAY || plan == PLAN_ADD);
      stall_park_full_q <= init_done && (plan == PLAN_OPEN || plan == PLAN_STEAL) && !park_room;
      stall_clear_wait_q <= init_done && (plan == PLAN_OPEN || plan == PLAN_STEAL)
                         && park_room && clear_wait;
    end
  end

  assign stall_replace    = stall_replace_q;
  assign stall_engine     = stall_engine_q;
  assign stall_replay     = stall_replay_q;
  assign stall_park_full  = stall_park_full_q;
  assign stall_clear_wait = stall_clear_wait_q;

endmodule
