// Update matcher against the reference model

class gob_update_checker;

  gob_ref_model    model;

  // Next unmatched publication and last update, per book side
  int              position[int unsigned];
  gob_update_t     last_update[int unsigned];
  longint          last_event[int unsigned];

  // Both-sides events whose book still had an update waiting at the conflation stage
  gob_both_check_t both_due                  [$];
  bit              both_waiting[longint];
  longint          both_count;
  longint          both_excused;

  // Gap flags consumed, and entries that an earlier flag may have covered
  int              gap_used[int unsigned];
  int              gap_soft[int unsigned];

  longint          checked;

  function new(gob_ref_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    position.delete();
    last_update.delete();
    last_event.delete();
    both_due.delete();
    both_waiting.delete();
    gap_used.delete();
    gap_soft.delete();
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

  // Gap flag rule; index is the event that the update carries
  function void check_gap(int unsigned book, longint index, bit gap);
    int used;
    int covered;
    int total;

    used = gap_used.exists(book) ? gap_used[book] : 0;
    covered = gap_soft.exists(book) ? gap_soft[book] : 0;
    total = model.gap_events.exists(book) ? model.gap_events[book].size() : 0;

    if (gap) begin
      if (used >= total) begin
        tb_error($sformatf("book %0d: update carries a gap flag with no gap pending", book));
      end
      while (used < total && model.gap_events[book][used] <= index) used++;
      covered = total;
    end else begin
      while (used < total && model.gap_events[book][used] <= index) begin
        if (used >= covered) begin
          tb_error($sformatf(
                   "book %0d: gap at event %0d not flagged by the update of event %0d",
                   book,
                   model.gap_events[book][used],
                   index
                   ));
        end
        used++;
      end
    end
    gap_used[book] = used;
    gap_soft[book] = covered;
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

  // Match one update; returns the publication position or -1
  function int check(gob_update_t update);
    int unsigned key;
    int          start;
    int          total;
    string       expected;

    checked++;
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
        position[key]    = index + 1;
        last_update[key] = update;
        check_gap(update.book, model.records[key][index].index, update.gap);

        // Both sides of one event leave bid first, unless the book was already waiting, where a
        // change merged into a popped update or one being formatted can send the ask side first
        if (update.side == SIDE_BID && last_event.exists(
                key + 1
            ) && last_event[key+1] == model.records[key][index].index && !both_waiting.exists(
                model.records[key][index].index
            )) begin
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

    expected = (total > 0) ? record_text(update.book, update.side, model.records[key][total-1]) :
        "no publication due";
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
