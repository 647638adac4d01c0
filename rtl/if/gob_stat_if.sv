// Event pulses for the global counters

interface gob_stat_if;
  import gob_pkg::*;

  // Issue stalls, one pulse a cycle with s_axis_tready low after reset
  logic             stall_replace;
  logic             stall_engine;
  logic             stall_replay;
  logic             stall_park_full;
  logic             stall_clear_wait;

  // Order table, with the number of displacement kicks in each cycle (at most three)
  logic [STASH_W:0] stash_used;
  logic [      1:0] kick;

  // Recentering: a cycle with a trigger waiting for an engine or a queue, each slide and jump
  // released, and each view that waited for a late far pull
  logic             trig_wait;
  logic             slide_done;
  logic             jump_done;
  logic [     15:0] rc_cycles;
  logic             pull_late;

  // Output
  logic             upd_sent;
  logic             upd_direct;
  logic             upd_conflated;

  modport hazard(
      output stall_replace,
      output stall_engine,
      output stall_replay,
      output stall_park_full,
      output stall_clear_wait
  );

  modport ordtab(output stash_used, output kick);

  modport recenter(output trig_wait, output slide_done, output jump_done, output rc_cycles);

  modport side(output pull_late);

  modport conflate(output upd_sent, output upd_direct, output upd_conflated);

  modport csr(
      input stall_replace,
      input stall_engine,
      input stall_replay,
      input stall_park_full,
      input stall_clear_wait,
      input stash_used,
      input kick,
      input trig_wait,
      input slide_done,
      input jump_done,
      input rc_cycles,
      input pull_late,
      input upd_sent,
      input upd_direct,
      input upd_conflated
  );
endinterface
