// Latency of direct-path updates

class gob_latency_monitor;

  gob_ref_model       model;
  gob_latency_entry_t pending[int unsigned] [$];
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

  // Handshake of every tracked beat, for the header that a late far pull carries
  longint             beat_cycle[longint];
  bit                 beat_replace[longint];

  // Late far pulls that excused a checked view change, and the checked views they held. Since
  // reset, every view change was checked and no event changed a book's state.
  longint             late_pulls;
  longint             held_views;
  bit                 all_checked;

  // Direct path by the rule of one update, checked where the output is ready at random: the
  // output ready from 3 cycles before the update is due, and every update of an earlier event
  // taken by then
  gob_update_checker  matcher;
  bit                 quiet;
  longint             quiet_checked;
  longint             claim_skipped;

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
    beat_cycle.delete();
    beat_replace.delete();
    armed       = 0;
    late_pulls  = 0;
    held_views  = 0;
    all_checked = 1;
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
    if (!result.tracked) return;
    beat_cycle[result.index]   = cycle;
    beat_replace[result.index] = result.replace;
    if (result.state_changed) begin
      all_checked = 0;
      return;
    end
    for (int side = 0; side < 2; side++) begin
      if (result.view_changed[side]) begin
        key = result.book * 2 + side;
        entry.position = model.records[key].size() - 1;
        entry.cycle = cycle;
        entry.replace = result.replace;
        entry.known = !model.book_uncertain(result.book);
        entry.direct = armed && cycle >= armed_from && entry.known;
        entry.index = result.index;

        // A late far pull may hold this view only if one of its levels lies outside the window
        entry.may_hold = model.records[key][entry.position].may_wait;
        if (!(enforce && entry.direct)) all_checked = 0;
        pending[key].push_back(entry);
      end
    end
  endfunction

  // Whether any update of an event before this one has not been taken
  function bit earlier_unsent(longint index);
    int done;
    foreach (model.records[key]) begin
      done = matcher.position.exists(key) ? matcher.position[key] : 0;
      if (done < model.records[key].size() && model.records[key][done].index < index) return 1;
    end
    return 0;
  endfunction

  // Settle the path of every view change due in this cycle, before its update can be taken. An
  // engine that claims the book while the event is in flight may park it, so such a change is
  // never checked.
  function void tick(longint cycle, bit ready, longint ready_since, longint last_take);
    longint due;
    bit     path_free;
    if (!quiet) return;
    path_free = ready && ready_since >= 0 && ready_since <= cycle - 3 && last_take <= cycle - 3;
    foreach (pending[key]) begin
      for (int position = 0; position < pending[key].size(); position++) begin
        due = pending[key][position].cycle + (pending[key][position].replace ? 15 : 14);
        if (due > cycle) break;
        if (due < cycle) continue;
        if (rc_last_claim.exists(
                key / 2
            ) && rc_last_claim[key/2] >= pending[key][position].cycle) begin
          if (pending[key][position].direct) claim_skipped++;
          pending[key][position].direct = 0;
          continue;
        end
        if (!path_free || pending[key][position].direct || !pending[key][position].known) continue;
        if (earlier_unsent(pending[key][position].index)) continue;
        pending[key][position].direct = 1;
        quiet_checked++;
      end
    end
  endfunction

  // The first view of a run and the window of its event, for the report of a wrong hold
  function void show_run(int unsigned key, int position);
    gob_model_record_t record;
    if (!model.records.exists(key) || position >= model.records[key].size()) return;
    record = model.records[key][position];
    $display("  first view of the run, seq %0d, best at offset %0d: %s", record.seq,
             int'(record.view.best_price) - int'(model.base_of(key / 2)), model.view_text(
             record.view));
    if (record.window >= 0) begin
      $display("  window of the side at that event: offsets %0d to %0d", record.window,
               record.window + model.win_ticks - 1);
    end else begin
      $display("  window of the side at that event: not known to the model");
    end
  endfunction

  // Views held for a late far pull, or errors when no late pull can explain them
  function bit hold_excused(int unsigned key, gob_latency_entry_t held[$], string what);
    if (held.size() == 0) return 1;
    if (held[0].may_hold) begin
      held_views += held.size();
      excused += held.size();
      return 1;
    end
    show_run(key, held[0].position);
    foreach (held[index]) begin
      tb_error(
          $sformatf(
          "book %0d side %0d: view change of cycle %0d %s", key / 2, key[0], held[index].cycle, what
          ));
    end
    return 0;
  endfunction

  // Check a guaranteed direct-path update, and measure the others when the output stayed ready.
  // A view change that is skipped or late on the direct path is excused only as a late far pull,
  // which holds the side's views from a change that leaves the side a level until the pulled
  // levels arrive and then sends one update, never early.
  function void note_update(int unsigned key, int position, longint cycle, longint last_low);
    gob_latency_entry_t entry;
    gob_latency_entry_t held     [$];
    longint             latency;
    longint             expected;
    bit                 may_hold;

    if (!pending.exists(key)) return;
    while (pending[key].size() > 0 && pending[key][0].position < position) begin
      if (complete || (enforce && pending[key][0].direct)) held.push_back(pending[key][0]);
      void'(pending[key].pop_front());
    end

    // An update of a state change may end a held run too
    if (pending[key].size() == 0 || pending[key][0].position != position) begin
      if (hold_excused(key, held, "never published") && held.size() > 0) late_pulls++;
      return;
    end

    entry    = pending[key].pop_front();
    latency  = cycle - entry.cycle;
    expected = entry.replace ? 15 : 14;

    // Direct path by the specification
    if (enforce && entry.direct) begin
      checked++;
      if (checked_minimum < 0 || latency < checked_minimum) checked_minimum = latency;
      if (latency > checked_maximum) checked_maximum = latency;
      may_hold = (held.size() > 0) ? held[0].may_hold : entry.may_hold;
      if (latency < expected || (latency > expected && !may_hold)) begin
        show_run(key, (held.size() > 0) ? held[0].position : entry.position);
        tb_error($sformatf(
                 "book %0d side %0d: latency %0d, expected %0d on the direct path",
                 key / 2,
                 key[0],
                 latency,
                 expected
                 ));
      end else if (latency > expected || held.size() > 0) begin
        if (latency > expected) begin
          held_views++;
          excused++;
        end
        if (hold_excused(key, held, "never published")) late_pulls++;
      end
    end else begin
      void'(hold_excused(key, held, "never published"));
    end

    if (last_low >= entry.cycle) return;
    measured++;
    if (minimum < 0 || latency < minimum) minimum = latency;
    if (latency > maximum) maximum = latency;
  endfunction

  // A late far pull that carries the header of an event which did not publish the side. The
  // views held before it are not sent, and the event must have been taken long enough before
  // the update to have been applied.
  function void excuse(int unsigned key, int position, longint event_index, longint cycle);
    gob_latency_entry_t held     [$];
    longint             expected;
    while (pending.exists(
        key
    ) && pending[key].size() > 0 && pending[key][0].position < position) begin
      if (complete || (enforce && pending[key][0].direct)) held.push_back(pending[key][0]);
      else excused++;
      void'(pending[key].pop_front());
    end
    void'(hold_excused(key, held, "held by a late far pull that cannot have held it"));
    if (!beat_cycle.exists(event_index)) return;
    expected = beat_replace[event_index] ? 15 : 14;
    if (cycle - beat_cycle[event_index] < expected) begin
      tb_error($sformatf(
               "book %0d side %0d: late far pull update %0d cycles after its event",
               key / 2,
               key[0],
               cycle - beat_cycle[event_index]
               ));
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
    if (quiet) begin
      $display(
          "latency: %0d of them due with the output ready and no earlier update waiting, %0d left out for a claim of the book in flight",
          quiet_checked, claim_skipped);
    end
    if (excused > 0) $display("latency: %0d view changes sent late by a far pull", excused);
    if (late_pulls > 0) begin
      $display("latency: %0d late far pulls held %0d checked view changes", late_pulls, held_views);
    end
    if (measured > 0) begin
      $display(
          "latency: min %0d max %0d over %0d updates with the output ready, conflation path included",
          minimum, maximum, measured);
    end else begin
      $display("latency: no update measured with the output ready");
    end
  endfunction

endclass
