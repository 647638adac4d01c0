// Exception-queue drain and compare

class gob_exc_checker;

  gob_csr_driver csr;
  gob_ref_model model;

  int reject_next;
  int overflow_next;
  int popped;
  bit matched[int];
  bit draining;
  bit pause;

  // Entries held for a replay with the design's far-full drops, then matched against it
  bit collect_far_full;
  bit far_replayed;
  gob_model_exc_t collected[$];

  // Cycle in which the beat of each expected entry was taken, and whether it was a REPLACE
  longint taken_cycle[$];
  bit taken_replace[$];

  // Entries removed by a flush, and the queue cycles of those that it may or may not remove
  int flushed;
  bit flush_pending;
  longint either_way[int];

  function new(gob_csr_driver csr, gob_ref_model model);
    this.csr   = csr;
    this.model = model;
  endfunction

  function void reset();
    reject_next   = 0;
    overflow_next = 0;
    popped        = 0;
    matched.delete();
    collected.delete();
    far_replayed = 0;
    taken_cycle.delete();
    taken_replace.delete();
    flushed       = 0;
    flush_pending = 0;
    either_way.delete();
  endfunction

  function void note_taken(longint cycle, bit replace);
    while (taken_cycle.size() < model.exceptions.size()) begin
      taken_cycle.push_back(cycle);
      taken_replace.push_back(replace);
    end
  endfunction

  // Rejects are queued 6 cycles after the beat, overflows and far-full drops 12, or 13 for a
  // REPLACE. This holds only for a book that is not parked.
  function longint queued_cycle(int index);
    if (!late_reason(model.exceptions[index].reason)) return taken_cycle[index] + 6;
    return taken_cycle[index] + (taken_replace[index] ? 13 : 12);
  endfunction

  // A flush acts in one cycle from its handshake to its response and keeps an entry queued in
  // that cycle, so it removes every entry queued before the handshake and none after the
  // response
  function void note_flush(longint taken, longint answered);
    longint queued;
    int     removed;
    removed = 0;
    for (int index = 0; index < model.exceptions.size(); index++) begin
      if (matched.exists(index)) continue;
      queued = queued_cycle(index);
      if (queued < taken) begin
        matched[index] = 1;
        removed++;
      end else if (queued <= answered) begin
        either_way[index] = queued;
      end
    end
    flushed += removed;
    flush_pending = 1;
    advance(0);
    advance(1);
    $display(
        "exceptions: flush taken in cycle %0d, answered in %0d, %0d entries removed, %0d either way",
        taken, answered, removed, either_way.num());
  endfunction

  // Once the queue has been drained, an entry that may have been flushed and was not popped was
  // flushed, and no flushed entry may be younger than a kept one
  function void settle_flush();
    longint kept_first;
    longint removed_last;
    int     kept;
    kept_first   = 64'h7FFF_FFFF_FFFF_FFFF;
    removed_last = -1;
    kept         = 0;
    foreach (either_way[index]) begin
      if (matched.exists(index)) begin
        kept++;
        if (either_way[index] < kept_first) kept_first = either_way[index];
      end else begin
        matched[index] = 1;
        flushed++;
        if (either_way[index] > removed_last) removed_last = either_way[index];
      end
    end
    if (removed_last >= kept_first) begin
      tb_error($sformatf(
               "flush removed an entry queued in cycle %0d but kept one queued in cycle %0d",
               removed_last,
               kept_first
               ));
    end
    $display("exceptions: of the entries either way, %0d kept and %0d flushed", kept,
             either_way.num() - kept);
    either_way.delete();
    flush_pending = 0;
    advance(0);
    advance(1);
  endfunction

  function bit same(gob_model_exc_t expected, gob_model_exc_t seen);
    return expected.reason == seen.reason && expected.locate == seen.locate
        && expected.book == seen.book && expected.order_id == seen.order_id
        && expected.seq == seen.seq;
  endfunction

  // Overflows and far-full drops are queued later than rejects
  function bit late_reason(gob_exc_e reason);
    return reason == EXC_LEVEL_OVERFLOW || reason == EXC_FAR_FULL;
  endfunction

  // Rejects and late entries each keep event order, and drops leave holes. An event of a parked
  // book queues its entry when it is replayed, so an entry may also match an earlier one that is
  // still unmatched.
  function void match(gob_model_exc_t seen);
    bit overflow;
    int index;

    // A far-full drop depends on the far store's hash, so it is held for the replay
    if (collect_far_full) begin
      collected.push_back(seen);
      return;
    end
    if (seen.reason == EXC_FAR_FULL && !far_replayed) begin
      tb_error($sformatf(
               "FAR_FULL at seq %0d, which only a test run with +far_replay can check", seen.seq));
      return;
    end

    overflow = late_reason(seen.reason);
    index    = overflow ? overflow_next : reject_next;
    for (; index < model.exceptions.size(); index++) begin
      if (late_reason(model.exceptions[index].reason) != overflow || matched.exists(index))
        continue;
      if (same(model.exceptions[index], seen)) begin
        matched[index] = 1;
        advance(overflow);
        return;
      end
    end
    tb_error($sformatf(
             "exception %s locate %0d book %0d order %0d seq %0d not expected (%0d orders live now)",
             seen.reason.name(),
             seen.locate,
             seen.book,
             seen.order_id,
             seen.seq,
             model.live_orders
             ));
  endfunction

  // Move a class's first unmatched entry past those matched
  function void advance(bit overflow);
    int index;
    index = overflow ? overflow_next : reject_next;
    while (index < model.exceptions.size() && (late_reason(
        model.exceptions[index].reason
    ) != overflow || matched.exists(
        index
    )))
    index++;
    if (overflow) overflow_next = index;
    else reject_next = index;
  endfunction

  // Entries of either class not matched yet
  function int unmatched();
    int count;
    count = 0;
    for (int index = 0; index < model.exceptions.size(); index++) begin
      if (matched.exists(index)) continue;
      if (index >= (late_reason(model.exceptions[index].reason) ? overflow_next : reject_next))
        count++;
    end
    return count;
  endfunction

  task drain();
    int unsigned    count;
    gob_model_exc_t seen;
    draining = 1;
    csr.exception_count(count);
    repeat (count) begin
      csr.pop_exception(seen);
      popped++;
      match(seen);
    end
    if (flush_pending) settle_flush();
    draining = 0;
  endtask

  // Background drain while traffic runs
  task run_background(int period);
    forever begin
      repeat (period) @(posedge csr.vif.clk);
      if (!pause) drain();
    end
  endtask

  task stop_background();
    pause = 1;
    while (draining) @(posedge csr.vif.clk);
  endtask

  // Every expected entry popped or counted as dropped
  task final_check();
    longint unsigned dropped;
    drain();
    csr.read_counter("EXCQ_DROP", dropped);
    $display("exceptions: %0d expected, %0d popped, %0d dropped", model.exceptions.size(), popped,
             dropped);
    if (flushed > 0) $display("exceptions: %0d flushed", flushed);
    if (popped + dropped + flushed != model.exceptions.size()) begin
      tb_error($sformatf(
               "exceptions: %0d popped, %0d dropped and %0d flushed, model expects %0d",
               popped,
               dropped,
               flushed,
               model.exceptions.size()
               ));
    end
    if (unmatched() > dropped) begin
      tb_error($sformatf(
               "exceptions: %0d expected entries missing, only %0d dropped", unmatched(), dropped));
    end
  endtask

endclass
