// Traffic generators and measurement tests

// Orders the generator believes live, kept apart from the reference model
class gob_shadow;

  longint unsigned  ids[int unsigned]                     [$];
  int               slot[int unsigned][longint unsigned];
  gob_model_order_t order[int unsigned][longint unsigned];
  int unsigned      total;

  function void reset();
    ids.delete();
    slot.delete();
    order.delete();
    total = 0;
  endfunction

  function int unsigned count(int unsigned book);
    return ids.exists(book) ? ids[book].size() : 0;
  endfunction

  function bit live(int unsigned book, longint unsigned id);
    return slot.exists(book) && slot[book].exists(id);
  endfunction

  function void add(int unsigned book, longint unsigned id, bit side, int price, int unsigned qty);
    gob_model_order_t entry;
    entry.side = side;
    entry.price = price;
    entry.qty = qty;
    slot[book][id] = count(book);
    order[book][id] = entry;
    ids[book].push_back(id);
    total++;
  endfunction

  // Forget every order of a cleared book
  function void clear(int unsigned book);
    if (!ids.exists(book)) return;
    total -= ids[book].size();
    ids.delete(book);
    slot.delete(book);
    order.delete(book);
  endfunction

  // Swap the last ID into the hole
  function void remove(int unsigned book, longint unsigned id);
    int              hole;
    longint unsigned moved;
    hole = slot[book][id];
    moved = ids[book][ids[book].size()-1];
    ids[book][hole] = moved;
    slot[book][moved] = hole;
    void'(ids[book].pop_back());
    slot[book].delete(id);
    order[book].delete(id);
    total--;
  endfunction

  // Favour the newest orders so that back-to-back events meet in the pipeline
  function longint unsigned pick(int unsigned book);
    if ($urandom_range(3) == 0) return ids[book][ids[book].size()-1];
    return ids[book][$urandom_range(ids[book].size()-1)];
  endfunction

endclass

class gob_tests;

  gob_env          env;
  gob_shadow       shadow;
  int unsigned     books;
  int unsigned     seq;
  longint unsigned timestamp;
  longint unsigned next_id;
  longint unsigned salt;
  int unsigned     last_book;
  int unsigned     spread;
  int unsigned     load_cap;
  bit              noise;

  // Rebuilds: chance per thousand beats of a CLEAR, and snapshot beats left per building book
  int unsigned     rebuild_permille;
  int unsigned     snapshot_left[int unsigned];
  int unsigned     rebuilds;

  function new(gob_env env);
    this.env  = env;
    shadow    = new();
    seq       = 32'hFFFF_FF00;
    timestamp = 64'h0000_2000_0000_0000;
    next_id   = 1;
    salt      = {$urandom(), $urandom()};
    spread    = (WIN_TICKS / 2 < 24) ? WIN_TICKS / 2 : 24;
    load_cap  = ORD_ENTRIES / 2;
  endfunction

  // Locates 1000 + book, or from the middle of a small directory
  function int unsigned locate_of(int unsigned book);
    if (DIR_LOCATES >= 1000 + NUM_BOOKS) return 1000 + book;
    return DIR_LOCATES / 2 + book;
  endfunction

  // Beyond the directory, or an unmapped entry at its top when the directory is small
  function int unsigned untracked_locate();
    int unsigned locate;
    locate = 60000 + $urandom_range(999);
    if (locate >= DIR_LOCATES && locate[0]) locate = DIR_LOCATES - 1 - locate % 8;
    return locate;
  endfunction

  function int unsigned base_of(int unsigned book);
    return 5000 + book * 1024;
  endfunction

  task program_books(int unsigned count);
    for (int unsigned book = 0; book < count; book++) begin
      bit refused;
      env.csr.set_directory(locate_of(book), book, 1, refused);
      if (refused)
        tb_error($sformatf("directory refused locate %0d for book %0d", locate_of(book), book));
      void'(env.model.set_directory(locate_of(book), book, 1));
      env.csr.set_base(book, base_of(book));
      env.model.set_base(book, base_of(book));
      env.log_register(REG_DIRECTORY, locate_of(book), book, 1);
      env.log_register(REG_BASE, book, base_of(book), 1);
    end
    $display("directory and bases set for %0d books", count);
  endtask

  // Scatter IDs so that the table sees unrelated keys
  function longint unsigned new_id();
    longint unsigned id;
    id = (next_id ^ salt) * 64'h9E37_79B9_7F4A_7C15;
    next_id++;
    return id ^ (id >> 29);
  endfunction

  // Bids below the middle of the window, asks above it
  function int price_for(int unsigned book, bit side);
    int middle;
    middle = base_of(book) + WIN_TICKS / 2;
    if (side == SIDE_BID) return middle - 1 - $urandom_range(spread - 1);
    return middle + $urandom_range(spread - 1);
  endfunction

  function gob_event_t beat(int etype, int unsigned book, bit side, longint unsigned id, int price,
                            int unsigned qty);
    gob_event_t result;
    result           = '0;
    result.etype     = etype[3:0];
    result.side      = side;
    result.locate    = locate_of(book);
    result.order_id  = id;
    result.price     = price;
    result.qty       = qty;
    result.seq       = seq;
    result.timestamp = timestamp;
    seq++;
    timestamp = timestamp + 1 + $urandom_range(3);

    // Fill the fields that the type ignores
    if (noise) begin
      result.flags = $urandom_range(7);
      if (etype != EV_ADD) result.side = $urandom_range(1);
      if (etype != EV_ADD && etype != EV_REPLACE) result.price = $urandom();
    end
    return result;
  endfunction

  function int unsigned next_book(int same_percent);
    if ($urandom_range(99) >= same_percent) last_book = $urandom_range(books - 1);
    return last_book;
  endfunction

  function gob_event_t make_add(int unsigned book);
    longint unsigned id;
    bit              side;
    int              price;
    int unsigned     qty;
    id    = new_id();
    side  = $urandom_range(1);
    price = price_for(book, side);
    qty   = 1 + $urandom_range(999);
    shadow.add(book, id, side, price, qty);
    return beat(EV_ADD, book, side, id, price, qty);
  endfunction

  // Reduce a live order; full removal with the given chance
  function gob_event_t make_reduce(int etype, int unsigned book, int full_percent);
    longint unsigned  id;
    gob_model_order_t entry;
    int unsigned      qty;
    if (shadow.count(book) == 0) return make_add(book);
    id    = shadow.pick(book);
    entry = shadow.order[book][id];
    if (entry.qty == 1 || $urandom_range(99) < full_percent) qty = entry.qty;
    else qty = 1 + $urandom_range(entry.qty - 2);
    if (qty == entry.qty) shadow.remove(book, id);
    else shadow.order[book][id].qty = entry.qty - qty;
    return beat(etype, book, 0, id, 0, qty);
  endfunction

  function gob_event_t make_delete(int unsigned book);
    longint unsigned id;
    if (shadow.count(book) == 0) return make_add(book);
    id = shadow.pick(book);
    shadow.remove(book, id);
    return beat(EV_DELETE, book, 0, id, 0, 0);
  endfunction

  function gob_event_t make_replace(int unsigned book);
    longint unsigned id;
    int              price;
    int unsigned     qty;
    if (shadow.count(book) == 0) return make_add(book);
    id    = shadow.pick(book);
    price = price_for(book, shadow.order[book][id].side);
    qty   = 1 + $urandom_range(999);
    shadow.order[book][id].price = price;
    shadow.order[book][id].qty   = qty;
    return beat(EV_REPLACE, book, 0, id, price, qty);
  endfunction

  // A deliberate fault; none of these changes a live order
  function gob_event_t make_error(int unsigned book);
    gob_event_t result;
    case ($urandom_range(
        9
    ))
      0: result = beat(EV_CANCEL, book, 0, new_id(), 0, 5);
      1: result = beat(EV_DELETE, book, 0, new_id(), 0, 0);
      2: result = beat(EV_REPLACE, book, 0, new_id(), price_for(book, 0), 5);
      3: begin
        if (shadow.count(book) == 0)
          result = beat(EV_ADD, book, 0, new_id(), price_for(book, 0), 0);
        else result = beat(EV_ADD, book, 1, shadow.pick(book), price_for(book, 1), 7);
      end
      4: result = beat(EV_ADD, book, 0, new_id(), price_for(book, 0), 0);
      5: begin
        if (shadow.count(book) == 0) result = beat(EV_CANCEL, book, 0, new_id(), 0, 1);
        else begin
          result = beat(EV_CANCEL, book, 0, shadow.pick(book), 0, 0);
          result.qty = shadow.order[book][result.order_id].qty + 1;
        end
      end
      6:
      result = beat(EV_ADD, book, 0, new_id(),
                    base_of(book) + env.model.range_ticks + $urandom_range(99), 5);
      7: result = beat(8 + $urandom_range(7), book, 0, new_id(), 0, 1);
      8: begin
        result = beat(EV_ADD, book, 0, new_id(), price_for(book, 0), 5);
        result.locate = untracked_locate();
      end
      default: result = beat(($urandom_range(1) == 0) ? EV_CLEAR : EV_LIVE, book, 0, 0, 0, 0);
    endcase
    return result;
  endfunction

  // Nearest book from this one that holds orders
  function int unsigned book_with_orders(int unsigned book);
    for (int unsigned step = 0; step < books; step++) begin
      if (shadow.count((book + step) % books) > 0) return (book + step) % books;
    end
    return book;
  endfunction

  // CLEAR a book, or send the next snapshot beat of a building book, or its LIVE
  function bit make_rebuild(int unsigned book, output gob_event_t result);
    if (rebuild_permille == 0) return 0;
    if (snapshot_left.exists(book)) begin
      if (snapshot_left[book] == 0) begin
        snapshot_left.delete(book);
        result = beat(EV_LIVE, book, 0, 0, 0, 0);
        return 1;
      end
      snapshot_left[book]--;

      // Snapshot ADDs keep to the load cap as well, and the usual mix runs in their place
      if ($urandom_range(2) != 0 && shadow.total < load_cap) begin
        result = make_add(book);
        return 1;
      end
      return 0;
    end
    if ($urandom_range(999) < rebuild_permille && snapshot_left.num() < 6) begin
      shadow.clear(book);
      snapshot_left[book] = 4 + $urandom_range(40);
      rebuilds++;
      result = beat(EV_CLEAR, book, 0, 0, 0, 0);
      return 1;
    end
    return 0;
  endfunction

  // Mix of the random test, with the table load held under the cap
  function gob_event_t make_random();
    int unsigned book;
    int          draw;
    gob_event_t  result;
    book = next_book(30);
    if (make_rebuild(book, result)) return result;
    draw = $urandom_range(99);
    if (draw < 38 && shadow.total >= load_cap) result = make_delete(book_with_orders(book));
    else if (draw < 38) result = make_add(book);
    else if (draw < 50) result = make_reduce(EV_CANCEL, book, 50);
    else if (draw < 60) result = make_reduce(EV_EXECUTE, book, 50);
    else if (draw < 75) result = make_delete(book);
    else if (draw < 94) result = make_replace(book);
    else result = make_error(book);

    // Rare sequence gap and level overflow
    if ($urandom_range(99) == 0) begin
      seq    = seq + 1 + $urandom_range(9);
      result.seq = seq - 1;
    end
    if ($urandom_range(
            999
        ) == 0 && result.etype == EV_ADD && result.qty != 0 && shadow.live(
            book, result.order_id
        )) begin
      result.qty = 32'hFFFF_FF00;
      shadow.order[book][result.order_id].qty = result.qty;
    end
    return result;
  endfunction

  // Keep the feed a few beats ahead
  task top_up(ref int remaining, input int depth);
    while (remaining > 0 && env.feed.items.size() < depth) begin
      env.feed.push_beat(make_random());
      remaining--;
    end
  endtask

  // Random traffic with errors, backpressure and one reset
  task run_random(int events, int book_count);
    int remaining;
    int half;
    int phase;
    int ready;
    int previous;

    books = book_count;
    noise = 1;
    if (!$value$plusargs("rebuild=%d", rebuild_permille)) rebuild_permille = 0;

    // A CLEAR beyond the epoch limit holds its book's LIVE until the sweeper's pass boundary
    if (rebuild_permille != 0) env.feed.drain_limit += 100000;
    program_books(books);
    env.latency.enforce       = 1;
    env.feed.drain_after_both = 1;
    previous                  = 100;
    fork
      env.exceptions.run_background(64);
    join_none

    for (int part = 0; part < 2; part++) begin
      half      = events / 2;
      remaining = half;
      phase     = 0;
      while (remaining > 0) begin
        // Change the output ready every 1,500 beats
        if ((half - remaining) / 1500 != phase) begin
          phase = (half - remaining) / 1500;
          case ($urandom_range(
              4
          ))
            1: ready = 70;
            2: ready = 30;
            3: ready = -1;
            default: ready = 100;
          endcase
          env.feed.push_ready(ready);
          if (ready < 0) env.feed.push_idle($urandom_range(200));

          // Back to a ready output, the direct path holds once the queue is empty
          if (ready == 100 && previous != 100) env.feed.push_drain();
          previous = ready;
        end
        top_up(remaining, 16);
        @(posedge env.vif.clk);
        if (remaining % 2000 == 0) begin
          $display("random: part %0d, %0d beats left, %0d updates", part, remaining,
                   env.strategy.received);
        end
      end

      // Reset under traffic once, then set the books up again
      if (part == 0) begin
        repeat ($urandom_range(20)) @(posedge env.vif.clk);
        env.exceptions.stop_background();
        $display("random: reset under traffic at cycle %0d", env.vif.cycle);
        env.feed.flush();
        env.reset_block(4);
        env.feed.push_ready(100);
        if (previous != 100) env.feed.push_drain();
        previous = 100;
        shadow.reset();
        snapshot_left.delete();
        program_books(books);
        env.exceptions.pause = 0;
      end
    end
    env.feed.wait_done();
    env.exceptions.stop_background();
    if (rebuild_permille != 0) $display("random: %0d rebuilds started", rebuilds);
  endtask

  // Output held for 10,000 cycles under traffic, then each dirty side exactly once
  task run_hold(int events, int book_count);
    int          remaining;
    int          dirty;
    int          twice;
    int          done;
    longint      sent_before;
    int unsigned key;

    books = book_count;
    program_books(books);

    // Warm up with the output ready
    remaining = events / 2;
    while (remaining > 0) begin
      top_up(remaining, 16);
      @(posedge env.vif.clk);
    end
    env.quiesce();

    // Hold the output and keep the traffic going
    $display("hold: output held at cycle %0d", env.vif.cycle);
    env.feed.push_ready(-1);
    remaining = events / 2;
    while (remaining > 0) begin
      top_up(remaining, 16);
      @(posedge env.vif.clk);
    end
    env.feed.wait_done();
    repeat (10000) @(posedge env.vif.clk);

    // Book sides with a view not yet sent
    dirty = 0;
    foreach (env.model.records[index]) begin
      done = env.matcher.position.exists(index) ? env.matcher.position[index] : 0;
      if (done < env.model.records[index].size()) dirty++;
    end

    // Release and count what leaves
    sent_before = env.strategy.received;
    env.strategy.sent_count.delete();
    env.strategy.counting = 1;
    env.strategy.set_ready(100);
    env.quiesce();
    env.strategy.counting = 0;
    twice = 0;
    foreach (env.strategy.sent_count[index]) begin
      key = index;
      if (env.strategy.sent_count[index] > 1) begin
        twice++;
        $display("hold: book %0d side %0d sent %0d times after the release", key / 2, key[0],
                 env.strategy.sent_count[index]);
      end
    end
    $display("hold: %0d dirty sides, %0d updates after the release, %0d sides sent twice", dirty,
             env.strategy.received - sent_before, twice);

    // Only the beat already waiting at the output may repeat a side
    if (twice > 1 || env.strategy.received - sent_before > dirty + 1) begin
      tb_error($sformatf(
               "hold: %0d updates for %0d dirty sides after the release",
               env.strategy.received - sent_before,
               dirty
               ));
    end
  endtask

  // Back-to-back view changes and back-to-back REPLACEs with the output ready
  task run_latency(int bursts);
    longint unsigned id;
    int              price;
    int              offset;

    books  = (NUM_BOOKS < 16) ? NUM_BOOKS : 16;
    offset = (WIN_TICKS / 2 < 100) ? WIN_TICKS / 2 : 100;
    program_books(books);
    env.latency.enforce  = 1;
    env.latency.complete = 1;
    for (int burst = 0; burst < bursts; burst++) begin
      // Adds on the top levels of several books
      for (int step = 0; step < 40; step++) begin
        int unsigned book;
        book  = step % books;
        id    = new_id();
        price = base_of(book) + offset + (step / books) % 3;
        shadow.add(book, id, SIDE_BID, price, 10 + step);
        env.feed.push_beat(beat(EV_ADD, book, SIDE_BID, id, price, 10 + step));
      end

      // REPLACEs among the same levels
      for (int step = 0; step < 40; step++) begin
        int unsigned book;
        book  = step % books;
        id    = shadow.pick(book);
        price = base_of(book) + offset + $urandom_range(2);
        shadow.order[book][id].price = price;
        shadow.order[book][id].qty   = 2 + $urandom_range(50);
        env.feed.push_beat(beat(EV_REPLACE, book, 0, id, price, shadow.order[book][id].qty));
      end

      // Executes against the same orders
      for (int step = 0; step < 40; step++) begin
        int unsigned book;
        book = step % books;
        env.feed.push_beat(make_reduce(EV_EXECUTE, book, 30));
      end
      env.feed.wait_done();
      $display("latency: burst %0d sent, %0d updates", burst, env.strategy.received);
    end
  endtask

  // Mix of the throughput target: 40/25/15/15/5, 30% on the same book
  function gob_event_t make_throughput(int unsigned target);
    int unsigned book;
    int          draw;
    int          full;
    book = next_book(30);
    draw = $urandom_range(99);

    // Hold the load near the target through the share of full removals
    full = 50 + (int'(shadow.total) - int'(target)) / 4;
    if (full < 0) full = 0;
    if (full > 100) full = 100;
    if (draw < 40) return make_add(book);
    if (draw < 65) return make_delete(book);
    if (draw < 80) return make_reduce(EV_CANCEL, book, full);
    if (draw < 95) return make_reduce(EV_EXECUTE, book, full);
    return make_replace(book);
  endfunction

  task run_throughput(int events, int ready_percent);
    int unsigned target;
    int          remaining;
    real         rate;

    books  = NUM_BOOKS;
    spread = WIN_TICKS / 2 - 1;
    program_books(books);
    target = ORD_ENTRIES * 3 / 4;

    // Pre-fill the order table to 75%
    $display("throughput: pre-filling %0d orders", target);
    while (shadow.total < target) begin
      if (env.feed.items.size() < 16) env.feed.push_beat(make_add($urandom_range(books - 1)));
      else @(posedge env.vif.clk);
    end
    env.feed.wait_done();
    env.quiesce();

    // Measured run
    env.feed.push_ready(ready_percent);
    env.feed.start_window();
    remaining = events;
    while (remaining > 0) begin
      while (remaining > 0 && env.feed.items.size() < 16) begin
        env.feed.push_beat(make_throughput(target));
        remaining--;
      end
      @(posedge env.vif.clk);
      if (remaining % 20000 == 0 && remaining > 0) begin
        $display("throughput: %0d events left, %0d orders live", remaining, shadow.total);
      end
    end
    env.feed.wait_done();
    rate = real'(env.feed.slots) / real'(env.feed.last_accept - env.feed.first_offer + 1);
    $display("throughput: %0.4f slots per cycle over %0d events (target 0.97), %0d orders live",
             rate, env.feed.accepted, shadow.total);
    if (rate < 0.97) tb_error($sformatf("throughput %0.4f below 0.97", rate));
  endtask

  // One ADD per cycle until the first TABLE_FULL or 95% load
  task run_fill();
    int unsigned       limit;
    int unsigned       added;
    int unsigned       first_reject;
    int unsigned       rejects;
    int unsigned       queued;
    gob_model_exc_t    seen;
    gob_ref_model      replay;
    gob_update_checker offline;
    int unsigned       full_seq     [$];
    int unsigned       step;
    int unsigned       stash;

    books  = NUM_BOOKS;
    spread = WIN_TICKS / 2 - 1;
    program_books(books);
    limit = ORD_ENTRIES * 95 / 100;
    env.csr.write(reg_addr("IRQ_MASK"), reg_addr("IRQ_EXCQ_MASK"));
    env.feed.logging = 1;
    env.strategy.deferred = 1;

    // Fill, stopping at the first exception
    while (added < limit && !env.vif.irq) begin
      if (env.feed.items.size() < 2) begin
        env.feed.push_beat(make_add(added % books));
        added++;
        if (added % 8192 == 0) $display("fill: %0d adds offered", added);
      end else begin
        @(posedge env.vif.clk);
      end
    end
    env.feed.wait_done();
    env.quiesce();

    // Rejected ADDs from the exception queue
    env.csr.exception_count(queued);
    repeat (queued) begin
      env.csr.pop_exception(seen);
      env.exceptions.popped++;
      if (seen.reason != EXC_TABLE_FULL)
        tb_error({"fill: unexpected exception ", seen.reason.name()});
      full_seq.push_back(seen.seq);
    end

    // Replay the log with the design's table-full decisions
    replay           = new(env.topn_levels, env.far_levels);
    replay.directory = env.model.directory;
    replay.base      = env.model.base;
    foreach (full_seq[index]) replay.table_full_seq[full_seq[index]] = 1;
    first_reject = 0;
    rejects      = 0;
    step         = 50;
    $display("fill: load    rejects (target: none below 85%%)");
    foreach (env.feed.log[index]) begin
      gob_model_result_t result;
      result = replay.apply(env.feed.log[index]);
      if (result.exc == EXC_TABLE_FULL) begin
        rejects++;
        if (rejects == 1) first_reject = replay.live_orders;
      end
      if (replay.live_orders * 100 >= step * ORD_ENTRIES) begin
        $display("fill: %0d%%    %0d", step, rejects);
        step += 5;
      end
    end
    $display("fill: %0.2f%%  %0d at the stop", 100.0 * replay.live_orders / ORD_ENTRIES, rejects);
    env.csr.read(reg_addr("STASH_USED"), stash);
    $display("fill: stash holds %0d of %0d entries at the stop", stash & reg_addr(
             "STASH_USED_COUNT_MASK"), STASH_ENTRIES);
    if (rejects > 0) begin
      $display("fill: first TABLE_FULL at %0.2f%% load (%0d of %0d entries)",
               100.0 * first_reject / ORD_ENTRIES, first_reject, ORD_ENTRIES);
      if (first_reject * 100 < ORD_ENTRIES * 85) tb_error("fill: TABLE_FULL below 85% load");
    end else begin
      $display("fill: no TABLE_FULL up to %0.2f%% load", 100.0 * replay.live_orders / ORD_ENTRIES);
    end
    if (replay.errors != 0) tb_error(replay.last_error);

    // Check the stored updates against the replay
    offline = new(replay);
    foreach (env.strategy.stored[index]) void'(offline.check(env.strategy.stored[index].update));
    begin
      string first;
      int    unsent;
      unsent = offline.unsent(first);
      if (unsent != 0)
        tb_error($sformatf("fill: %0d book sides unpublished, first %s", unsent, first));
    end
    $display("fill: %0d updates checked against the replay", offline.checked);

    // Hand the replay to the common end checks
    env.model.exceptions = replay.exceptions;
    env.model.counters = replay.counters;
    env.model.book_applied = replay.book_applied;
    env.model.book_rejected = replay.book_rejected;
    env.model.book_updates = replay.book_updates;
    env.model.book_causes = replay.book_causes;
    env.model.book_causes_stale = replay.book_causes_stale;
    env.model.book_state = replay.book_state;
    env.model.view = replay.view;
    env.model.live_orders = replay.live_orders;
    env.model.recenter_events += replay.recenter_events;
    env.model.windows_lost += replay.recenter_events;
    env.exceptions.reject_next = replay.exceptions.size();
    env.strategy.deferred = 0;
    env.matcher.model = replay;
    env.matcher.position = offline.position;
    env.matcher.last_update = offline.last_update;
    env.matcher.sent_index = offline.sent_index;
    env.matcher.sent_seq = offline.sent_seq;
  endtask

endclass
