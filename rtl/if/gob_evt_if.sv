// Decoded events from ingress to issue

interface gob_evt_if;
  import gob_pkg::*;

  // S1: beat accepted in the previous cycle, issued in this one
  logic       valid;
  gob_event_t evt;

  // S0: a REPLACE beat is handshaken in this cycle
  logic       replace_accept;

  // Issue plan: the slot two cycles ahead is free for a new beat
  logic       accept_next;

  modport ingress (
    output valid,
    output evt,
    output replace_accept,
    input  accept_next
  );

  modport hazard (
    input  valid,
    input  evt,
    input  replace_accept,
    output accept_next
  );
endinterface
