// Latency of direct-path updates

class gob_latency_monitor;

  gob_ref_model       model;
  gob_latency_entry_t pending[int unsigned][$];
  longint             minimum;
  longint             maximum;
  longint             measured;
  bit                 enforce;
  bit                 complete;

  function new(gob_ref_model model);
    this.model = model;
    reset();
    minimum  = -1;
    maximum  = -1;
    measured = 0;
  endfunction

  function void reset();
    pending.delete();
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
        pending[key].push_back(entry);
      end
    end
  endfunction

  // Measure when the output was ready all the way from the handshake
  function void note_update(int unsigned key, int position, longint cycle, longint last_low);
    gob_latency_entry_t entry;
    longint             latency;
    longint             expected;

    if (!pending.exists(key)) return;
    while (pending[key].size() > 0 && pending[key][0].position < position) begin
      if (complete) begin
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

    entry = pending[key].pop_front();
    if (last_low >= entry.cycle) return;
    latency  = cycle - entry.cycle;
    expected = entry.replace ? 15 : 14;
    measured++;
    if (minimum < 0 || latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
    if (enforce && latency != expected) begin
      tb_error($sformatf(
               "book %0d side %0d: latency %0d, expected %0d", key / 2, key[0], latency, expected));
    end
  endfunction

  function void report();
    if (measured > 0 && enforce) begin
      $display("latency: min %0d max %0d (limit 16) over %0d updates", minimum, maximum, measured);
    end else if (measured > 0) begin
      $display("latency: min %0d max %0d over %0d updates, conflation path included", minimum,
               maximum, measured);
    end else begin
      $display("latency: no direct-path update measured");
    end
  endfunction

endclass
