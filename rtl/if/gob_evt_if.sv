// Decoded events from ingress to issue

interface gob_evt_if;
  import gob_pkg::*;

  // S1: beat accepted in the previous cycle, issued in this one
  logic                      valid;
  gob_event_t                evt;

  // S0: handshakes in this cycle
  logic                      beat_accept;
  logic                      replace_accept;
  logic                      clear_accept;

  // S0: the offered beat was refused and is not a CLEAR, so the next cycle offers it again
  logic                      held_not_clear;

  // S0: a register read asks for the slot two cycles ahead
  logic                      steal;

  // Issue plan: the slot two cycles ahead is free for a new beat, is left without any RAM read
  // for a register read, or is the second slot of a REPLACE
  logic                      accept_next;
  logic                      steal_placed;
  logic                      add_planned;

  // A CLEAR taken without a free queue, which reads its directory entry only when it is issued
  logic                      clear_wait;
  logic       [LOCATE_W-1:0] clear_wait_locate;

  modport ingress(
      output valid,
      output evt,
      output beat_accept,
      output replace_accept,
      output clear_accept,
      output held_not_clear,
      output steal,
      input accept_next,
      input steal_placed,
      input add_planned,
      input clear_wait,
      input clear_wait_locate
  );

  modport hazard(
      input valid,
      input evt,
      input beat_accept,
      input replace_accept,
      input clear_accept,
      input held_not_clear,
      input steal,
      output accept_next,
      output steal_placed,
      output add_planned,
      output clear_wait,
      output clear_wait_locate
  );
endinterface
