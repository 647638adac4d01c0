// Update checker against short, late and skipped views

class gob_checker_tests;

  gob_ref_model       model;
  gob_update_checker  matcher;
  gob_latency_monitor latency;
  int unsigned        seq;
  longint             cycle;
  longint             beat_cycle[int unsigned];
  int                 probes;
  int                 failures;

  // New model and checkers, with one book whose bid window is placed around offset top
  function void fresh();
    model           = new(TOPN_PUB, 1);
    matcher         = new(model);
    latency         = new(model);
    latency.enforce = 1;
    latency.arm(0);
    void'(model.set_directory(100, 0, 1));
    model.set_base(0, 10000);
    seq   = 1;
    cycle = 100;
    beat_cycle.delete();
  endfunction

  function gob_model_result_t send(int etype, longint unsigned id, int offset, int unsigned qty);
    gob_event_t        beat;
    gob_model_result_t result;
    beat            = '0;
    beat.etype      = etype[3:0];
    beat.side       = SIDE_BID;
    beat.locate     = 100;
    beat.order_id   = id;
    beat.price      = 10000 + offset;
    beat.qty        = qty;
    beat.seq        = seq;
    beat.timestamp  = 64'h1000 + seq;
    beat_cycle[seq] = cycle;
    seq++;
    result = model.apply(beat);
    latency.note_beat(result, cycle);
    cycle++;
    return result;
  endfunction

  function gob_update_t update_of(gob_model_record_t record);
    gob_update_t update;
    update            = '0;
    update.side       = SIDE_BID;
    update.state      = record.state;
    update.nlevels    = record.view.nlevels;
    update.best_price = record.view.best_price;
    update.best_qty   = record.view.best_qty;
    update.best_count = record.view.best_count;
    update.depth      = record.view.depth;
    update.seq        = record.seq;
    update.timestamp  = record.timestamp;
    update.locate     = record.locate;
    return update;
  endfunction

  // Hand one update to the checkers as the strategy model does, delay cycles after its beat
  function void deliver(gob_update_t update, int delay);
    int     position;
    longint taken;
    taken    = beat_cycle[update.seq] + delay;
    position = matcher.check(update, taken - 1);
    if (position >= 0) latency.note_update(0, position, taken, -1);
    else if (matcher.late_position >= 0) begin
      latency.excuse(0, matcher.late_position, matcher.late_index, taken);
    end
  endfunction

  // As deliver, for either side
  function void deliver_side(gob_update_t update, int delay);
    int          position;
    int unsigned key;
    longint      taken;
    key      = update.book * 2 + update.side;
    taken    = beat_cycle[update.seq] + delay;
    position = matcher.check(update, taken - 1);
    if (position >= 0) latency.note_update(key, position, taken, -1);
    else if (matcher.late_position >= 0) begin
      latency.excuse(key, matcher.late_position, matcher.late_index, taken);
    end
  endfunction

  function gob_model_record_t latest();
    return model.records[0][model.records[0].size()-1];
  endfunction

  function gob_model_record_t latest_event();
    return model.history[0][model.history[0].size()-1];
  endfunction

  // Ten bids from top down, each published on time. With far levels, five window bids and six
  // far bids below the window, so that a removal of the best brings a far level into the view.
  function void build(int top, bit with_far);
    gob_model_result_t result;
    for (int level = 0; level < (with_far ? 5 : 10); level++) begin
      result = send(EV_ADD, 1 + level, top - level, 10 + level);
      if (result.published[0]) deliver(update_of(latest()), 14);
    end
    if (!with_far) return;
    for (int level = 0; level < 6; level++) begin
      result = send(EV_ADD, 50 + level, top - 300 - level, 7);
      if (result.published[0]) deliver(update_of(latest()), 14);
    end
  endfunction

  // Offset of a new bid below the view that publishes nothing, in the window or among the far bids
  function int deep_offset(int top, bit with_far);
    return with_far ? top - 400 : top - 20;
  endfunction

  function void expect_errors(string what, int errors_before, bit fault);
    int seen;
    probes++;
    seen = error_count - errors_before;
    if (fault && seen == 0) begin
      $display("checker: %s was not caught", what);
      failures++;
    end else if (!fault && seen != 0) begin
      $display("checker: %s raised %0d errors", what, seen);
      failures++;
    end else begin
      $display("checker: %s %s", what, fault ? "caught" : "accepted");
    end
  endfunction

  // Each probe on a window-only side, where nothing may be late, and on a side with a far level
  task run();
    int                errors_before;
    int                saved_limit;
    int                saved_errors;
    gob_update_t       update;
    gob_model_record_t first;
    string             where;

    saved_limit  = max_errors;
    saved_errors = error_count;
    max_errors   = 1 << 30;

    for (int far = 0; far < 2; far++) begin
      where = far ? "with a far level" : "window only";

      // Remove the best and publish on time
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      deliver(update_of(latest()), 14);
      expect_errors({"view on time, ", where}, errors_before, 0);

      // Show four of the five levels
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      update          = update_of(latest());
      update.nlevels  = 4;
      update.depth[3] = '0;
      $display("checker: a short view follows");
      deliver(update, 14);
      expect_errors({"short view, ", where}, errors_before, 1);

      // Publish six cycles late
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      $display("checker: a late view follows");
      deliver(update_of(latest()), 20);
      expect_errors({"late view, ", where}, errors_before, !far);

      // Skip the first of two removals and send the second on time
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      void'(send(EV_DELETE, 2, 0, 0));
      $display("checker: a skipped view follows");
      deliver(update_of(latest()), 14);
      expect_errors({"skipped view, ", where}, errors_before, !far);

      // Send a removal's view late with the header of a later ADD that published nothing
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      void'(send(EV_ADD, 60, deep_offset(1000, far), 5));
      update = update_of(latest_event());
      $display("checker: a held view with a later header follows");
      deliver(update, 18);
      expect_errors({"held view under a later header, ", where}, errors_before, !far);

      // Send one view on time and again six cycles later
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      update = update_of(latest());
      deliver(update, 14);
      $display("checker: the same view sent twice follows");
      deliver(update, 20);
      expect_errors({"view sent twice, ", where}, errors_before, 1);

      // Send a held view under a later header twice
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      void'(send(EV_ADD, 60, deep_offset(1000, far), 5));
      update = update_of(latest_event());
      deliver(update, 18);
      $display("checker: a held view sent twice follows");
      deliver(update, 21);
      expect_errors({"held view sent twice, ", where}, errors_before, 1);

      // Send a view on time, then a held update of an older event of the side
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      void'(send(EV_ADD, 60, deep_offset(1000, far), 5));
      first = latest_event();
      void'(send(EV_DELETE, 2, 0, 0));
      deliver(update_of(latest()), 14);
      $display("checker: a held update of an earlier event follows");
      deliver(update_of(first), 20);
      expect_errors({"held update of an earlier event, ", where}, errors_before, 1);

      // Send a held view with the state of a stale mark made after its event
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_EXECUTE, 1, 0, 10));
      model.mark_stale(0);
      update       = update_of(latest_event());
      update.state = ST_STALE;
      $display("checker: a held view with the state of a later mark follows");
      deliver(update, 20);
      expect_errors({"held view with a later mark, ", where}, errors_before, !far);

      // Send the ask update of a both-sides event before its bid update
      fresh();
      build(1000, far);
      errors_before = error_count;
      void'(send(EV_ADD, 70, 20000, 5));
      update      = update_of(model.records[1][model.records[1].size()-1]);
      update.side = SIDE_ASK;
      $display("checker: an ask update ahead of its bid update follows");
      deliver_side(update, 14);
      deliver_side(update_of(latest()), 16);
      expect_errors({"ask update first, ", where}, errors_before, !far);
    end

    // A far level below a view of window levels does not excuse a late or held view
    fresh();
    build(1000, 0);
    void'(send(EV_ADD, 50, 1000 - 300, 7));
    errors_before = error_count;
    void'(send(EV_EXECUTE, 1, 0, 10));
    $display("checker: a late view of window levels above a far level follows");
    deliver(update_of(latest()), 20);
    expect_errors("late view of window levels above a far level", errors_before, 1);

    fresh();
    build(1000, 0);
    void'(send(EV_ADD, 50, 1000 - 300, 7));
    errors_before = error_count;
    void'(send(EV_EXECUTE, 1, 0, 10));
    void'(send(EV_ADD, 60, 1000 - 20, 5));
    $display("checker: a held view of window levels above a far level follows");
    deliver(update_of(latest_event()), 18);
    expect_errors("held view of window levels above a far level", errors_before, 1);

    max_errors  = saved_limit;
    error_count = saved_errors;
    $display("checker: %0d probes, %0d wrong", probes, failures);
    if (failures != 0)
      tb_error($sformatf("checker: %0d of %0d probes went wrong", failures, probes));
  endtask

endclass
