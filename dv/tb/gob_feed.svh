// Feed-handler model

class gob_feed;

  virtual gob_tb_if   vif;
  gob_ref_model       model;
  gob_strategy        strategy;
  gob_latency_monitor latency;
  gob_csr_driver      csr;
  gob_exc_checker     exceptions;

  gob_feed_item_t     items                     [$];
  gob_event_t         current;
  bit                 offering;
  int                 idle_left;

  // Beat log for an offline replay, and a trace of every beat
  bit                 trace;
  bit                 logging;
  gob_event_t         log                       [$];

  // Stall watchdog
  longint             offer_since;
  longint             stall_limit                    = 100000;

  // Output drain before the direct path is checked again, and the last cycle in which a
  // recentering that the feed waits for may still hold its book
  bit                 drain_after_both;
  bit                 draining;
  longint             drain_since;
  longint             drain_limit;
  longint             parked_until;

  // Recentering counters when no recentering could last run, and the book of the one event since
  // then that may have needed a recentering, whose windows the counters then confirm
  longint unsigned    slides_seen;
  longint unsigned    jumps_seen;
  longint unsigned    waits_seen;
  bit                 confirm_pending;
  int unsigned        confirm_book;

  // Lose a book's windows when an engine claims it rather than at the event that needs the move,
  // and take them back at the release when no beat of the book was taken meanwhile
  bit                 lose_at_claim;
  longint             book_beat[int unsigned];
  bit                 claim_clean[int unsigned];
  longint             releases_kept;
  longint             releases_lost;

  // Throughput window
  longint             accepted;
  longint             slots;
  longint             first_offer;
  longint             last_accept;
  longint             last_accept_any;

  function new(virtual gob_tb_if vif, gob_ref_model model, gob_strategy strategy,
               gob_latency_monitor latency);
    this.vif      = vif;
    this.model    = model;
    this.strategy = strategy;
    this.latency  = latency;
    first_offer   = -1;
    last_accept   = -1;
    drain_limit   = 8 * (2 * NUM_BOOKS + 6) + 1000;
  endfunction

  // Print a taken beat and what the model published for it
  function void show(gob_model_result_t result);
    $display("beat %0d cycle %0d: type %0d locate %0d side %0d order %0d price %0d qty %0d seq %0d",
             result.index, vif.cycle, current.etype, current.locate, current.side,
             current.order_id, $signed(current.price), current.qty, current.seq);
    for (int side = 0; side < 2; side++) begin
      if (result.published[side]) begin
        $display("  publishes book %0d side %0d: %s", result.book, side, model.view_text(
                 model.view_of(result.book, side[0])));
      end
    end
    if (result.exc != EXC_NONE) $display("  exception %s", result.exc.name());
  endfunction

  function void push_beat(gob_event_t beat);
    gob_feed_item_t item;
    item.kind   = ITEM_BEAT;
    item.beat   = beat;
    item.amount = 0;
    items.push_back(item);
  endfunction

  function void push_idle(int cycles);
    gob_feed_item_t item;
    item.kind   = ITEM_IDLE;
    item.beat   = '0;
    item.amount = cycles;
    items.push_back(item);
  endfunction

  // Ready change in stream order; -1 hold, 100 high, else duty
  function void push_ready(int encoded);
    gob_feed_item_t item;
    item.kind   = ITEM_READY;
    item.beat   = '0;
    item.amount = encoded;
    items.push_back(item);
  endfunction

  // Offer nothing until every due update has left, then check the direct path
  function void push_drain();
    gob_feed_item_t item;
    item.kind   = ITEM_DRAIN;
    item.beat   = '0;
    item.amount = 0;
    items.push_back(item);
  endfunction

  function bit done();
    return items.size() == 0 && !offering && idle_left == 0 && !draining;
  endfunction

  // Drop every beat not yet offered; the one on the port stays until taken
  function void flush();
    items.delete();
    idle_left = 0;
    draining  = 0;
  endfunction

  function void start_drain();
    draining    = 1;
    drain_since = vif.cycle;
  endfunction

  // Every view published and the output quiet, so the conflation queue is empty
  function bit output_drained();
    string first;
    int    unsent;
    unsent = strategy.matcher.unsent(first);
    return unsent == 0 && vif.cycle - strategy.last_valid > 16 && vif.cycle - last_accept_any > 16
        && vif.cycle > parked_until;
  endfunction

  // Every recentering ended with the reset
  function void reset();
    slides_seen     = 0;
    jumps_seen      = 0;
    waits_seen      = 0;
    confirm_pending = 0;
    parked_until    = 0;
  endfunction

  // Confirm the windows of the event that paused the feed, then let every lost window rest. No
  // recentering runs now, so the counters moved only for that event.
  task settle_recentering();
    longint unsigned slides;
    longint unsigned jumps;
    longint unsigned waits;
    int unsigned     slide_max;
    int unsigned     jump_max;
    string           problem;
    if (model.far_levels && csr != null) begin
      // An engine can still hold a book that no event asks to move any more
      if (lose_at_claim) while (rc_busy != 0) @(posedge vif.clk);

      // A trigger that waited for an engine can end past its limit, so after any wait the
      // counters are read only once no trigger has waited for a whole jump limit
      csr.read_counter("TRIG_WAIT", waits);
      for (int tries = 0; waits != waits_seen && tries < 64; tries++) begin
        waits_seen = waits;
        repeat (RC_TRIGGER_STAGE + RC_JUMP_LIMIT) @(posedge vif.clk);
        csr.read_counter("TRIG_WAIT", waits);
      end
      waits_seen = waits;
      if (lose_at_claim) while (rc_busy != 0) @(posedge vif.clk);
      csr.read_counter("SLIDE_DONE", slides);
      csr.read_counter("JUMP_DONE", jumps);
      if (confirm_pending) begin
        problem = model.confirm_moves(confirm_book, slides - slides_seen, jumps - jumps_seen);
        if (problem != "") begin
          csr.read(reg_addr("RC_SLIDE_MAX"), slide_max);
          csr.read(reg_addr("RC_JUMP_MAX"), jump_max);
          tb_error($sformatf(
                   "%s (longest slide %0d, jump %0d cycles so far)",
                   problem,
                   slide_max & reg_addr(
                       "RC_MAX_CYCLES_MASK"
                   ),
                   jump_max & reg_addr(
                       "RC_MAX_CYCLES_MASK"
                   )
                   ));
        end
      end
      slides_seen = slides;
      jumps_seen  = jumps;
    end
    confirm_pending = 0;
    model.settle_windows();
    if (trace) $display("settle cycle %0d: windows rest where no recentering is needed", vif.cycle);
  endtask

  // A release of a book that took no beat from shortly before its claim until just after the
  // release has an empty park queue, and its engine read the state that the model holds, so the
  // slide or jump that it counted says which of the allowed windows the book now has
  localparam int RELEASE_MARGIN = 8;
  localparam int CLAIM_MARGIN = STAGES + 2;

  function void take_release(gob_release_t freed);
    string problem;
    if (!freed.single || !claim_clean.exists(
            freed.book
        ) || !claim_clean[freed.book] || (rc_held_book[0] == int'(freed.book)) ||
            (rc_held_book[1] == int'(freed.book)) || (rc_last_claim.exists(
            freed.book
        ) && rc_last_claim[freed.book] > freed.claimed)) begin
      releases_lost++;
      return;
    end
    if (book_beat.exists(freed.book) && book_beat[freed.book] >= freed.claimed - CLAIM_MARGIN) begin
      releases_lost++;
      return;
    end
    problem = model.confirm_moves(freed.book, freed.slides, freed.jumps);
    if (problem != "") begin
      releases_lost++;
      return;
    end
    for (int side = 0; side < 2; side++) begin
      if (model.win_lost.exists(freed.book * 2 + side))
        model.win_lost.delete(freed.book * 2 + side);
      if (trace && model.win_start.exists(freed.book * 2 + side)) begin
        $display("release cycle %0d: book %0d side %0d window at %p after %0d slides and %0d jumps",
                 vif.cycle, freed.book, side, model.win_start[freed.book*2+side], freed.slides,
                 freed.jumps);
      end
    end
    if (model.claimed.exists(freed.book)) model.claimed.delete(freed.book);
    releases_kept++;
  endfunction

  function void start_window();
    accepted    = 0;
    slots       = 0;
    first_offer = -1;
    last_accept = -1;
  endfunction

  task wait_done();
    while (!done()) @(posedge vif.clk);
  endtask

  task run();
    gob_model_result_t result;
    gob_feed_item_t    item;

    forever begin
      @(posedge vif.clk);

      // Take the claims of the last cycles before the beat of this one
      while (rc_claimed.size() > 0) begin
        int unsigned claimed;
        claimed = rc_claimed.pop_front();
        if (lose_at_claim && model.far_levels) begin
          claim_clean[claimed] = !model.book_uncertain(claimed);
          model.lose_windows(claimed);
          model.claimed[claimed] = 1;
        end
      end
      while (rc_released.size() > 0 && rc_released[0].released + RELEASE_MARGIN <= vif.cycle) begin
        gob_release_t freed;
        freed = rc_released.pop_front();
        if (lose_at_claim && model.far_levels) take_release(freed);
      end

      // Beat taken at this edge
      if (offering && vif.s_axis_tvalid && vif.s_axis_tready && vif.rst_n) begin
        result = model.apply(current);
        if (exceptions != null) exceptions.note_taken(vif.cycle, result.replace);
        if (trace) show(result);
        if (result.gap) strategy.matcher.note_gap(vif.cycle);
        if (result.tracked && current.etype == EV_CLEAR) begin
          strategy.matcher.note_clear(result, current.seq, vif.cycle);
        end
        latency.note_beat(result, vif.cycle);
        if (logging) log.push_back(current);
        if (result.tracked) book_beat[result.book] = vif.cycle;
        accepted++;
        slots += result.replace ? 2 : 1;
        last_accept     = vif.cycle;
        last_accept_any = vif.cycle;
        offering        = 0;

        // A recentering parks the book, so its later events have no fixed latency. With the
        // feed paused the engine works on the state that needed it, as the model does, and the
        // counters then say which of the windows the model allows it took. Otherwise the model
        // no longer knows that book's windows until no recentering can run. Either way the
        // output is not taken as drained before the book is surely released, because it can
        // drain long before that.
        if (result.recenter) begin
          if (vif.cycle + RC_TRIGGER_STAGE + RC_SLIDE_LIMIT > parked_until) begin
            parked_until = vif.cycle + RC_TRIGGER_STAGE + RC_SLIDE_LIMIT;
          end
          if (result.jump && vif.cycle + RC_TRIGGER_STAGE + RC_JUMP_LIMIT > parked_until) begin
            parked_until = vif.cycle + RC_TRIGGER_STAGE + RC_JUMP_LIMIT;
          end
          if (latency.armed && drain_after_both) begin
            if (!result.state_changed) start_drain();
            confirm_pending = 1;
            confirm_book    = result.book;
            latency.disarm(0);
          end else if (!lose_at_claim) begin
            model.lose_windows(result.book);
          end
        end

        // The second update of a both-sides event may queue what follows
        if (result.state_changed) begin
          strategy.matcher.note_both(result, vif.cycle);
          if (latency.armed && drain_after_both) start_drain();
          latency.disarm(0);
        end
      end

      // Resume once the output has drained, with the direct path guaranteed if it stays ready
      if (draining) begin
        if (output_drained()) begin
          if (strategy.mode == READY_HIGH) begin
            settle_recentering();
            latency.arm(vif.cycle + 1);
          end else if (confirm_pending) begin
            model.lose_windows(confirm_book);
            confirm_pending = 0;
          end
          draining = 0;
        end else if (vif.cycle - ((parked_until > drain_since) ? parked_until : drain_since)
                     > drain_limit) begin
          string first;
          int    unsent;
          unsent = strategy.matcher.unsent(first);
          void'(strategy.matcher.clears_unsent(1));
          tb_error($sformatf(
                   "output not drained after %0d cycles, %0d book sides unpublished%s%s, %0d engines holding a book",
                   drain_limit,
                   unsent,
                   (unsent > 0) ? ", first " : "",
                   first,
                   rc_busy
                   ));
          draining = 0;
        end
      end

      // A beat offered for this long means the input is stuck
      if (offering && vif.rst_n && vif.cycle - offer_since > stall_limit) begin
        tb_error($sformatf("s_axis_tready low for %0d cycles with a beat offered", stall_limit));
      end

      // Next beat, idle or ready change
      if (!offering) begin
        if (idle_left > 0) idle_left--;
        while (!offering && idle_left == 0 && !draining && items.size() > 0) begin
          item = items.pop_front();
          case (item.kind)
            ITEM_BEAT: begin
              current  = item.beat;
              offering = 1;
            end
            ITEM_IDLE:  idle_left = item.amount;
            ITEM_DRAIN: if (strategy.mode == READY_HIGH) start_drain();
            default: begin
              strategy.set_ready(item.amount);
              if (trace) $display("ready cycle %0d: %0d", vif.cycle, item.amount);
            end
          endcase
        end
        if (offering) offer_since = vif.cycle + 1;
        if (offering && first_offer < 0) first_offer = vif.cycle + 1;
        vif.s_axis_tvalid <= offering;
        if (offering) vif.s_axis_tdata <= current;
      end
    end
  endtask

endclass
