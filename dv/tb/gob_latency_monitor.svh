// Latency of direct-path updates

class gob_latency_monitor;

  gob_ref_model       model;
  gob_latency_entry_t pending[int unsigned][$];
  longint             minimum;
  longint             maximum;
  longint             measured;
  bit                 enforce;
  bit                 complete;

  // Direct path guaranteed for beats taken from armed_from on
  bit                 armed;
  longint             armed_from;
  longint             checked;
  longint             checked_minimum;
  longint             checked_maximum;
  longint             excused;

  function new(gob_ref_model model);
    this.model = model;
    reset();
    minimum         = -1;
    maximum         = -1;
    measured        = 0;
    checked         = 0;
    checked_minimum = -1;
    checked_maximum = -1;
  endfunction

  function void reset();
    pending.delete();
    armed = 0;
  endfunction

  // Start checking once the output is ready and nothing waits in the conflation queue
  function void arm(longint cycle);
    armed      = 1;
    armed_from = cycle;
  endfunction

  // Stop checking new beats; with the output no longer ready, drop the beats in flight too
  function void disarm(bit in_flight);
    armed = 0;
    if (in_flight) begin
      foreach (pending[key]) begin
        for (int index = 0; index < pending[key].size(); index++) pending[key][index].direct = 0;
      end
    end
  endfunction

  // Note every view change of a beat that changes no state
  function void note_beat(gob_model_result_t result, longint cycle);
    gob_latency_entry_t entry;
    int unsigned        key;
    if (!result.tracked || result.state_changed) return;
    for (int side = 0; side < 2; side++) begin
      if (result.view_changed[side]) begin
        key            = result.book * 2 + side;
        entry.position = model.records[key].size() - 1;
        entry.cycle    = cycle;
        entry.replace  = result.replace;
        entry.direct   = armed && cycle >= armed_from && !model.book_uncertain(result.book);
        pending[key].push_back(entry);
      end
    end
  endfunction

  // Check a guaranteed direct-path update, and measure the others when the output stayed ready
  function void note_update(int unsigned key, int position, longint cycle, longint last_low);
    gob_latency_entry_t entry;
    longint             latency;
    longint             expected;

    if (!pending.exists(key)) return;
    while (pending[key].size() > 0 && pending[key][0].position < position) begin
      if (complete || (enforce && pending[key][0].direct)) begin
        tb_error($sformatf(
                 "book %0d side %0d: view change of cycle %0d never published",
                 key / 2,
                 key[0],
                 pending[key][0].cycle
                 ));
      end
      void'(pending[key].pop_front());
    end
    if (pending[key].size() == 0 || pending[key][0].position != position) return;

    entry    = pending[key].pop_front();
    latency  = cycle - entry.cycle;
    expected = entry.replace ? 15 : 14;

    // Direct path by the specification
    if (enforce && entry.direct) begin
      checked++;
      if (checked_minimum < 0 || latency < checked_minimum) checked_minimum = latency;
      if (latency > checked_maximum) checked_maximum = latency;
      if (latency != expected) begin
        tb_error($sformatf(
                 "book %0d side %0d: latency %0d, expected %0d on the direct path",
                 key / 2,
                 key[0],
                 latency,
                 expected
                 ));
      end
    end

    if (last_low >= entry.cycle) return;
    measured++;
    if (minimum < 0 || latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
  endfunction

  // A late far pull publishes outside the fixed latency
  function void excuse(int unsigned key, int position);
    if (!pending.exists(key)) return;
    while (pending[key].size() > 0 && pending[key][0].position < position) begin
      void'(pending[key].pop_front());
      excused++;
    end
  endfunction

  function void report();
    if (checked > 0) begin
      $display(
          "latency: %0d direct-path updates checked, min %0d max %0d (target 14, 15 for a REPLACE)",
          checked, checked_minimum, checked_maximum);
    end else if (enforce) begin
      tb_error("latency: no direct-path update checked");
    end
    if (excused > 0) $display("latency: %0d view changes sent late by a far pull", excused);
    if (measured > 0) begin
      $display(
          "latency: min %0d max %0d over %0d updates with the output ready, conflation path included",
          minimum, maximum, measured);
    end else begin
      $display("latency: no update measured with the output ready");
    end
  endfunction

endclass
