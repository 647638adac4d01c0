// Event pulses for the global counters

interface gob_stat_if;
  import gob_pkg::*;

  // Issue stalls, one pulse a cycle with s_axis_tready low after reset
  logic                 stall_replace;
  logic                 stall_engine;
  logic                 stall_replay;
  logic                 stall_park_full;

  // Order table
  logic [STASH_W:0]     stash_used;
  logic                 kick;

  // Output
  logic                 upd_sent;
  logic                 upd_direct;
  logic                 upd_conflated;

  modport hazard (
    output stall_replace,
    output stall_engine,
    output stall_replay,
    output stall_park_full
  );

  modport ordtab (
    output stash_used,
    output kick
  );

  modport conflate (
    output upd_sent,
    output upd_direct,
    output upd_conflated
  );

  modport csr (
    input  stall_replace,
    input  stall_engine,
    input  stall_replay,
    input  stall_park_full,
    input  stash_used,
    input  kick,
    input  upd_sent,
    input  upd_direct,
    input  upd_conflated
  );
endinterface
