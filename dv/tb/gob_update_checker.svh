// Update matcher against the reference model

class gob_update_checker;

  gob_ref_model    model;

  // Next unmatched publication and last update, per book side
  int              position[int unsigned];
  gob_update_t     last_update[int unsigned];
  longint          last_event[int unsigned];

  // Event and seq of the last update of each side since reset, held or not
  longint          sent_index[int unsigned];
  int unsigned     sent_seq[int unsigned];
  longint          sent_cycle[int unsigned];

  // Both-sides events whose book still had an update waiting at the conflation stage
  gob_both_check_t both_due                  [$];
  bit              both_waiting[longint];
  longint          both_count;
  longint          both_excused;

  // Cycle at which each gap was found, gaps consumed per side, and gaps that an earlier flag may
  // have covered
  longint          gap_found                 [$];
  int              gap_used[int unsigned];
  int              gap_soft[int unsigned];

  // Updates that a late far pull sent with the header of the side's latest event, in all and since
  // reset, and the event of the last one
  longint          late_pulls;
  longint          late_since_reset;
  int              late_position;
  longint          late_index;
  longint          offered_cycle;

  // CLEARs taken while views of a side were still due, and whether the output was idle just
  // before the update being checked was offered. A CLEAR whose views went out, and one that
  // conflation may have folded into the rebuilt book's update, are counted apart.
  gob_clear_mark_t clear_marks[int unsigned]     [$];
  bit              offer_idle                         = 1;
  longint          clears_sent;
  longint          clears_merged;

  longint          checked;

  function new(gob_ref_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    position.delete();
    last_update.delete();
    last_event.delete();
    sent_index.delete();
    sent_seq.delete();
    sent_cycle.delete();
    both_due.delete();
    both_waiting.delete();
    gap_found.delete();
    gap_used.delete();
    gap_soft.delete();
    clear_marks.delete();
    late_since_reset = 0;
  endfunction

  // Note the views of each side of a CLEAR's book still due when the CLEAR is taken
  function void note_clear(gob_model_result_t result, int unsigned seq, longint cycle);
    gob_clear_mark_t mark;
    int unsigned     key;
    int              done;
    for (int side = 0; side < 2; side++) begin
      key  = result.book * 2 + side;
      done = position.exists(key) ? position[key] : 0;
      if (!model.records.exists(key) || done >= model.records[key].size()) continue;
      mark.index   = result.index;
      mark.seq     = seq;
      mark.records = model.records[key].size();
      mark.cycle   = cycle;
      clear_marks[key].push_back(mark);
    end
  endfunction

  // Report views of events before a CLEAR that no update of an event before it sent
  function void clear_loss(int unsigned key, gob_clear_mark_t mark, int start, string seen);
    bit held;
    held = 0;
    for (int index = start; index < mark.records; index++) begin
      if (model.records[key][index].may_wait) held = 1;
    end
    $display(
        "  events   book %0d side %0d: %0d views due, seq %0d to %0d, before the CLEAR of seq %0d taken at cycle %0d",
        key / 2, key[0], mark.records - start, model.records[key][start].seq,
        model.records[key][mark.records-1].seq, mark.seq, mark.cycle);
    $display("  expected %s, or a later event of the side before the CLEAR", record_text(
             key / 2, key[0], model.records[key][mark.records-1]));
    $display("  seen     %s", seen);
    tb_error($sformatf(
             "%s lost at a CLEAR: book %0d side %0d, the view of seq %0d was never sent, %s",
             held ? "held view" : "view",
             key / 2,
             key[0],
             model.records[key][mark.records-1].seq,
             (seen == "nothing") ? "and nothing has come since" : $sformatf(
                 "and an update from after the CLEAR of seq %0d came first", mark.seq
             )
             ));
  endfunction

  // An update of an event after a CLEAR must find every view of the side from before it sent.
  // The views may be conflated into the rebuilt book's update only if the output could have held
  // them back until then, which an idle output just before the offer rules out.
  function void check_clears(int unsigned key, int start, longint index, gob_update_t update);
    gob_clear_mark_t mark;
    if (!clear_marks.exists(key)) return;
    while (clear_marks[key].size() > 0 && clear_marks[key][0].index < index) begin
      mark = clear_marks[key].pop_front();
      if (start >= mark.records) clears_sent++;
      else if (!offer_idle) clears_merged++;
      else clear_loss(key, mark, start, update_text(update));
    end
  endfunction

  // Sides whose views from before a CLEAR are still unsent, reported as lost
  function int clears_unsent(bit report);
    int count;
    int done;
    count = 0;
    foreach (clear_marks[key]) begin
      done = position.exists(key) ? position[key] : 0;
      foreach (clear_marks[key][index]) begin
        if (done >= clear_marks[key][index].records) continue;
        if (report && count == 0) clear_loss(key, clear_marks[key][index], done, "nothing");
        count++;
        break;
      end
    end
    return count;
  endfunction

  // Note a gap as the ingress finds it, three cycles after its handshake
  function void note_gap(longint cycle);
    gap_found.push_back(cycle + 3);
  endfunction

  function gob_view_t view_of_update(gob_update_t update);
    gob_view_t result;
    result.nlevels    = update.nlevels;
    result.best_price = update.best_price;
    result.best_qty   = update.best_qty;
    result.best_count = update.best_count;
    result.depth      = update.depth;
    return result;
  endfunction

  function string update_text(gob_update_t update);
    return $sformatf(
        "book %0d side %0d state %0d gap %0d seq %0d ts 0x%0h locate %0d: %s",
        update.book,
        update.side,
        update.state,
        update.gap,
        update.seq,
        update.timestamp,
        update.locate,
        model.view_text(
            view_of_update(update)
        )
    );
  endfunction

  function string record_text(int unsigned book, bit side, gob_model_record_t record);
    return $sformatf(
        "book %0d side %0d state %0d seq %0d ts 0x%0h locate %0d: %s",
        book,
        side,
        record.state,
        record.seq,
        record.timestamp,
        record.locate,
        model.view_text(
            record.view
        )
    );
  endfunction

  function bit record_matches(gob_model_record_t record, gob_update_t update);
    return record.view == view_of_update(update) && record.state == update.state && record.seq ==
        update.seq && record.timestamp == update.timestamp && record.locate == update.locate;
  endfunction

  // Gap flag rule per book side. A gap found before an update was formatted must be carried by
  // it, unless an earlier flagged update of the side covered it, and one found after must be
  // carried by a later update. Gaps found within two cycles of the format cycle may be either.
  function void check_gap(int unsigned key, longint index, bit gap, longint offered);
    int     used;
    int     covered;
    int     total;
    int     must;
    int     maybe;
    longint found;

    used    = gap_used.exists(key) ? gap_used[key] : 0;
    covered = gap_soft.exists(key) ? gap_soft[key] : 0;
    total   = model.gap_beats.size();
    must    = used;
    maybe   = used;
    for (int position = used; position < total; position++) begin
      found = (offered >= 0 && position < gap_found.size()) ? gap_found[position] : -1;
      if (model.gap_beats[position] <= index || (found >= 0 && found <= offered - 3)) begin
        must = position + 1;
      end
      if (found < 0 || found < offered) maybe = position + 1;
      else if (model.gap_beats[position] > index) break;
    end

    if (gap) begin
      if (maybe <= used) begin
        tb_error($sformatf(
                 "book %0d side %0d: update carries a gap flag with no gap pending", key / 2, key[0]
                 ));
      end
      if (must > used) used = must;
      if (maybe > covered) covered = maybe;
    end else begin
      for (int position = (used > covered) ? used : covered; position < must; position++) begin
        tb_error($sformatf(
                 "book %0d side %0d: gap at beat %0d not flagged by the update of event %0d",
                 key / 2,
                 key[0],
                 model.gap_beats[position],
                 index
                 ));
      end
      if (must > used) used = must;
      if (used > covered) covered = used;
    end
    gap_used[key] = used;
    gap_soft[key] = covered;
  endfunction

  // Earlier views of the book at a both-sides event, its own records being the last ones
  function void note_both(gob_model_result_t result, longint cycle);
    gob_both_check_t entry;
    entry.index    = result.index;
    entry.book     = result.book;
    entry.last_bid = model.records[result.book*2].size() - 2;
    entry.last_ask = model.records[result.book*2+1].size() - 2;
    entry.due      = cycle + (result.replace ? 13 : 12);
    both_due.push_back(entry);
    both_count++;
  endfunction

  // A view of the side from before the event not yet delivered
  function bit waiting(int unsigned key, int record);
    return record >= 0 && !(position.exists(key) && position[key] > record);
  endfunction

  // Look at due books before the updates of this cycle are taken
  function void tick(longint cycle);
    gob_both_check_t entry;
    bit              bid_waiting;
    bit              ask_waiting;
    while (both_due.size() > 0 && both_due[0].due <= cycle) begin
      entry       = both_due.pop_front();
      bid_waiting = waiting(entry.book * 2, entry.last_bid);
      ask_waiting = waiting(entry.book * 2 + 1, entry.last_ask);
      if (bid_waiting || ask_waiting) begin
        both_waiting[entry.index] = 1;
        both_excused++;
      end
    end
  endfunction

  // Every update of a side carries a later event of that side than its previous update
  function bit repeated(int unsigned key, longint index, gob_update_t update);
    if (!sent_index.exists(key) || index > sent_index[key]) return 0;
    $display("  received %s", update_text(update));
    if (last_update.exists(key)) $display("  previous %s", update_text(last_update[key]));
    tb_error($sformatf(
             "book %0d side %0d: update of seq %0d offered at cycle %0d carries event %0d, not later than event %0d (seq %0d) of the side's previous update, offered at cycle %0d",
             key / 2,
             key[0],
             update.seq,
             offered_cycle,
             index,
             sent_index[key],
             sent_seq[key],
             sent_cycle[key]
             ));
    return 1;
  endfunction

  function void note_sent(int unsigned key, longint index, gob_update_t update);
    sent_index[key] = index;
    sent_seq[key]   = update.seq;
    sent_cycle[key] = offered_cycle;
  endfunction

  // Drop the side's latest-event entries older than an event already matched
  function void prune_history(int unsigned key, longint index);
    if (!model.history.exists(key)) return;
    while (model.history[key].size() > 0 && model.history[key][0].index < index) begin
`ifdef VERILATOR
      // Slice instead, because version 5.052 emits a read-only lookup for this pop_front
      model.history[key] = model.history[key][1:$];
`else
      void'(model.history[key].pop_front());
`endif
    end
  endfunction

  // An update held for a late far pull carries the view and header of the side's latest event,
  // which need not have published the side. A side can have waited for one only if the view of
  // an event since its last matched update had a level outside the window of that event.
  function bit late_pull(gob_update_t update, int unsigned key, int start);
    int total;
    int repeat_entry;
    bit far_run;
    total = model.records.exists(key) ? model.records[key].size() : 0;
    far_run = 0;
    repeat_entry = -1;
    if (!model.far_levels || !model.history.exists(key)) return 0;
    for (int entry = 0; entry < model.history[key].size(); entry++) begin
      if (start > 0 && model.history[key][entry].index < model.records[key][start-1].index)
        continue;
      if (model.history[key][entry].may_wait) far_run = 1;
      if (!record_matches(model.history[key][entry], update)) continue;

      // Look further for a later event with the same header, then fail the repeat
      if (sent_index.exists(key) && model.history[key][entry].index <= sent_index[key]) begin
        if (repeat_entry < 0) repeat_entry = entry;
        continue;
      end
      if (!far_run) begin
        tb_error($sformatf(
                 "book %0d side %0d: update of seq %0d held as for a late far pull, but no view since the side's last update had a level outside its window",
                 key / 2,
                 key[0],
                 update.seq
                 ));
        return 0;
      end

      // Publications up to that event are taken as sent
      late_position = start;
      while (late_position < total
             && model.records[key][late_position].index <= model.history[key][entry].index) begin
        late_position++;
      end
      check_clears(key, start, model.history[key][entry].index, update);
      position[key]    = late_position;
      last_update[key] = update;
      last_event[key]  = model.history[key][entry].index;
      note_sent(key, model.history[key][entry].index, update);
      check_gap(key, model.history[key][entry].index, update.gap, offered_cycle);
      // Take the index before the prune, which shifts the entries
      late_index = model.history[key][entry].index;
      prune_history(key, late_index);
      late_pulls++;
      late_since_reset++;
      return 1;
    end
    if (repeat_entry >= 0) return repeated(key, model.history[key][repeat_entry].index, update);
    return 0;
  endfunction

  // Say when an unmatched update shows fewer levels than the side held at the event it carries
  function void short_view(gob_update_t update, int unsigned key);
    if (!model.history.exists(key) && !model.records.exists(key)) return;
    if (model.records.exists(key)) begin
      foreach (model.records[key][index]) begin
        if (model.records[key][index].seq == update.seq
            && model.records[key][index].view.nlevels > update.nlevels) begin
          $display("  short    update shows %0d levels, the view at seq %0d has %0d",
                   update.nlevels, update.seq, model.records[key][index].view.nlevels);
          return;
        end
      end
    end
    if (model.history.exists(key)) begin
      foreach (model.history[key][index]) begin
        if (model.history[key][index].seq == update.seq
            && model.history[key][index].view.nlevels > update.nlevels) begin
          $display("  short    update shows %0d levels, the view at seq %0d has %0d",
                   update.nlevels, update.seq, model.history[key][index].view.nlevels);
          return;
        end
      end
    end
  endfunction

  // Match one update; returns the publication position, or -1 for a late pull or no match
  function int check(gob_update_t update, longint offered = -1);
    int unsigned key;
    int          start;
    int          total;
    string       expected;

    checked++;
    late_position = -1;
    offered_cycle = offered;
    if (update.reserved != 0) tb_error("update reserved bits [511:488] not zero");
    if (update.book >= model.num_books) begin
      tb_error($sformatf("update for book %0d beyond the build", update.book));
      return -1;
    end

    key   = update.book * 2 + update.side;
    start = position.exists(key) ? position[key] : 0;
    total = model.records.exists(key) ? model.records[key].size() : 0;

    // Conflation may skip publications, never reorder them
    for (int index = start; index < total; index++) begin
      if (record_matches(model.records[key][index], update)) begin
        void'(repeated(key, model.records[key][index].index, update));
        check_clears(key, start, model.records[key][index].index, update);
        note_sent(key, model.records[key][index].index, update);
        position[key]    = index + 1;
        last_update[key] = update;
        check_gap(key, model.records[key][index].index, update.gap, offered);
        prune_history(key, model.records[key][index].index);

        // Both sides of one event leave bid first, unless the book was already waiting, where a
        // change merged into a popped update or one being formatted can send the ask side first.
        // A bid side that may have been held for a far pull does not hold the ask side either.
        if (update.side == SIDE_BID && last_event.exists(
                key + 1
            ) && last_event[key+1] == model.records[key][index].index && !both_waiting.exists(
                model.records[key][index].index
            ) && !model.records[key][index].far_possible) begin
          tb_error($sformatf(
                   "book %0d: ask update of event %0d left before its bid update",
                   update.book,
                   last_event[key+1]
                   ));
        end
        last_event[key] = model.records[key][index].index;
        return index;
      end
    end
    if (late_pull(update, key, start)) return -1;

    expected = (total > 0) ? record_text(update.book, update.side, model.records[key][total-1]) :
        "no publication due";
    short_view(update, key);
    $display("  received %s", update_text(update));
    $display("  latest   %s", expected);
    for (int index = start; index < total && index < start + 4; index++) begin
      $display("  due      %s", record_text(update.book, update.side, model.records[key][index]));
    end
    tb_error($sformatf(
             "update matches no due view of book %0d side %0d (%0d due)",
             update.book,
             update.side,
             total - start
             ));
    return -1;
  endfunction

  // Every book side published up to its last view
  function int unsent(output string first);
    int count;
    int done;
    count = 0;
    first = "";
    foreach (model.records[key]) begin
      done = position.exists(key) ? position[key] : 0;
      if (done < model.records[key].size()) begin
        if (count == 0) begin
          first = record_text(key / 2, key[0], model.records[key][model.records[key].size()-1]);
        end else if (count < 16) begin
          first = {first, $sformatf("; book %0d side %0d", key / 2, key[0])};
        end
        count++;
      end
    end
    return count;
  endfunction

endclass
