// Recentering tests and measurements

// Recentering counters and registers, named as in the register header without GOB_CNT_ or GOB_
localparam string RC_SLIDE_COUNT = "SLIDE_DONE";
localparam string RC_JUMP_COUNT = "JUMP_DONE";
localparam string RC_SLIDE_MAX = "RC_SLIDE_MAX";
localparam string RC_JUMP_MAX = "RC_JUMP_MAX";

// Fixed latency of a single-slot event. The fill tests also bound the gap between two replayed
// updates and the longest input stall, far below the time a held view waits for a far pull, and
// park a book every RC_PULL_STEP cycles over the RC_PULL_SPAN cycles before its pull merges.
localparam int RC_FIXED_LATENCY = 14;
localparam int RC_REPLAY_GAP = 8;
localparam int RC_STALL_LONGEST = 16;
localparam int RC_PULL_STEP = 4;
localparam int RC_PULL_SPAN = 80;

// One accepted beat, for slot counts over an interval
typedef struct {
  longint      cycle;
  bit          tracked;
  int unsigned book;
  int unsigned slots;
  int unsigned seq;
} gob_rc_beat_t;

// One update taken, in arrival order
typedef struct {
  longint      cycle;
  int unsigned book;
  bit          side;
  int unsigned seq;
} gob_rc_update_t;

// An event whose update is checked against the window rule. A quiet entry starts a new run of a
// book side after the output has drained.
typedef struct {
  int unsigned book;
  bit          side;
  int unsigned seq;
  bit          parked;
  bit          in_window;
  bit          quiet;
} gob_rc_watch_t;

class gob_rc_tests extends gob_tests;

  // Orders by book * 2 + side, window and far levels apart
  gob_shadow      near_orders;
  gob_shadow      far_orders;
  int unsigned    first_background;
  int             far_share;
  int unsigned    pool_cap;

  // Beats and updates seen at the ports
  bit             watching;
  gob_rc_beat_t   taken                                    [$];
  longint         update_cycle[int unsigned][int unsigned];
  gob_rc_update_t updates_seen                             [$];
  longint         stall_run;
  longint         stall_longest;

  // Random walk of each side's prices
  int             center[int unsigned];
  int             drift[int unsigned];
  gob_event_t     pending                                  [$];

  // Sequence gaps per thousand beats of the random mix
  int unsigned    gap_permille;

  function new(gob_env env);
    super.new(env);
    near_orders = new();
    far_orders  = new();
    pool_cap    = 24;
  endfunction

  // Run one of these tests by name
  task run(string test, int events, int book_count, output bit known);
    string kind;
    int    ready;
    known = 1;
    if (!$value$plusargs("far_share=%d", far_share)) far_share = 50;
    if (!$value$plusargs("kind=%s", kind)) kind = "slide_up";
    case (test)
      "rc_measure":     run_measure(kind);
      "rc_random":      run_rc_random(events, book_count);
      "rc_far_latency": run_far_latency(events);
      "rc_evict_race":  run_evict_race();
      "far_full":       run_far_full();
      "park_full":      run_park_full();
      "rc_pull_queue":  run_pull_queue(kind);
      "rc_drain_jump":  run_drain_jump(events, book_count);
      "rc_fill":        run_fill(kind);
      "throughput_inside": begin
        if (!$value$plusargs("ready=%d", ready)) ready = 80;
        run_throughput_inside(events, ready);
      end
      default:          known = 0;
    endcase
  endtask

  // Window layout, as offsets from the book's base
  function int bucket();
    return BUCKET_TICKS;
  endfunction

  function int bid_window();
    return (8000 / bucket()) * bucket() - 2 * bucket();
  endfunction

  function int bid_anchor();
    return bid_window() + 2 * bucket() + bucket() / 8;
  endfunction

  function int ask_window();
    return (8400 / bucket()) * bucket() - bucket();
  endfunction

  function int ask_anchor();
    return ask_window() + bucket() + bucket() / 8;
  endfunction

  // Prices of the other books, behind the anchor or far on the worse side
  function int near_price(int unsigned book, bit side);
    if (side == SIDE_BID)
      return base_of(book) + $urandom_range(bid_anchor() - 1, bid_window() + bucket() + 1);
    return base_of(book) + $urandom_range(ask_window() + 3 * bucket() - 1, ask_anchor() + 1);
  endfunction

  function int far_price(int unsigned book, bit side);
    if (side == SIDE_BID) return base_of(book) + $urandom_range(bid_window() - 2 * bucket(), 1000);
    return base_of(book) + $urandom_range(15000, ask_window() + 6 * bucket());
  endfunction

  // Read a recentering figure by name, from the counters or the registers
  task read_figure(string name, output longint unsigned value);
    int unsigned word;
    value = 0;
    if (gob_counter_index(name) >= 0) begin
      env.csr.read_counter(name, value);
    end else if (gob_reg_known(name) != 0) begin
      env.csr.read(reg_addr(name), word);
      word  = word & reg_addr("RC_MAX_CYCLES_MASK");
      value = word;
    end else begin
      tb_error({"recentering register not in the header: ", name});
    end
  endtask

  task read_recenters(output longint unsigned slides, output longint unsigned jumps);
    read_figure(RC_SLIDE_COUNT, slides);
    read_figure(RC_JUMP_COUNT, jumps);
  endtask

  // Record every beat taken, the cycle of every update and the longest input stall
  task watch_ports();
    gob_event_t     seen;
    gob_update_t    update;
    gob_rc_beat_t   entry;
    gob_rc_update_t arrival;
    forever begin
      @(posedge env.vif.clk);
      if (watching && env.vif.rst_n && env.vif.s_axis_tvalid && !env.vif.s_axis_tready) begin
        stall_run++;
        if (stall_run > stall_longest) stall_longest = stall_run;
      end else begin
        stall_run = 0;
      end
      if (watching && env.vif.rst_n && env.vif.s_axis_tvalid && env.vif.s_axis_tready) begin
        seen          = env.vif.s_axis_tdata;
        entry.cycle   = env.vif.cycle;
        entry.seq     = seen.seq;
        entry.slots   = (seen.etype == EV_REPLACE) ? 2 : 1;
        entry.tracked = env.model.directory.exists(seen.locate);
        entry.book    = entry.tracked ? env.model.directory[seen.locate] : 0;
        taken.push_back(entry);
      end
      if (watching && env.vif.rst_n && env.vif.m_axis_tvalid && env.vif.m_axis_tready) begin
        update = env.vif.m_axis_tdata;
        update_cycle[update.book][update.seq] = env.vif.cycle;
        arrival.cycle = env.vif.cycle;
        arrival.book = update.book;
        arrival.side = update.side;
        arrival.seq = update.seq;
        updates_seen.push_back(arrival);
      end
    end
  endtask

  function longint taken_cycle(int unsigned seq);
    foreach (taken[index]) if (taken[index].seq == seq) return taken[index].cycle;
    return -1;
  endfunction

  // Slots of books outside the busy set taken in [first, last)
  function longint other_slots(longint first, longint last, bit busy[int unsigned]);
    longint total;
    total = 0;
    foreach (taken[index]) begin
      if (taken[index].cycle < first || taken[index].cycle >= last) continue;
      if (taken[index].tracked && busy.exists(taken[index].book)) continue;
      total += taken[index].slots;
    end
    return total;
  endfunction

  // Slots of the busy books' own beats taken in [first, last)
  function longint busy_slots(longint first, longint last, bit busy[int unsigned]);
    longint total;
    total = 0;
    foreach (taken[index]) begin
      if (taken[index].cycle < first || taken[index].cycle >= last) continue;
      if (taken[index].tracked && busy.exists(taken[index].book)) total += taken[index].slots;
    end
    return total;
  endfunction

  // Make a beat to be sent later, leaving the sequence where it is
  function gob_event_t draft(int etype, int unsigned book, bit side, longint unsigned id, int price,
                             int unsigned qty);
    int unsigned     saved_seq;
    longint unsigned saved_timestamp;
    gob_event_t      result;
    saved_seq       = seq;
    saved_timestamp = timestamp;
    result          = beat(etype, book, side, id, price, qty);
    seq             = saved_seq;
    timestamp       = saved_timestamp;
    return result;
  endfunction

  // Give a drafted beat the next sequence number
  function gob_event_t restamp(gob_event_t made);
    made.seq       = seq;
    made.timestamp = timestamp;
    seq++;
    timestamp++;
    return made;
  endfunction

  // Queue one ADD and keep it in a shadow
  function void push_add(gob_shadow pool, int unsigned book, bit side, int price, int unsigned qty,
                         output longint unsigned id);
    id = new_id();
    pool.add(book * 2 + side, id, side, price, qty);
    env.feed.push_beat(beat(EV_ADD, book, side, id, price, qty));
  endfunction

  // Anchor bid and ask that place both windows and are never removed
  task place_anchors(int unsigned book);
    longint unsigned id;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 1000, id);
    near_orders.remove(book * 2 + SIDE_BID, id);
    push_add(near_orders, book, SIDE_ASK, base_of(book) + ask_anchor(), 1000, id);
    near_orders.remove(book * 2 + SIDE_ASK, id);
  endtask

  // Anchors, window levels and far levels of the other books
  task set_up_background(int unsigned near_count, int unsigned far_count);
    longint unsigned id;
    for (int unsigned book = first_background; book < books; book++) place_anchors(book);
    for (int unsigned book = first_background; book < books; book++) begin
      for (int side = 0; side < 2; side++) begin
        repeat (near_count) begin
          push_add(near_orders, book, side[0], near_price(book, side[0]), 1 + $urandom_range(99),
                   id);
        end
        repeat (far_count) begin
          push_add(far_orders, book, side[0], far_price(book, side[0]), 1 + $urandom_range(99), id);
        end
      end
      if (env.feed.items.size() > 64) env.feed.wait_done();
    end
    env.feed.wait_done();
  endtask

  // One event of the other books, on a far level with the chance far_share
  function gob_event_t make_background();
    int unsigned      book;
    int unsigned      key;
    bit               side;
    bit               far;
    int               draw;
    int               price;
    int unsigned      qty;
    longint unsigned  id;
    gob_shadow        pool;
    gob_model_order_t entry;

    book = first_background + $urandom_range(books - first_background - 1);
    side = $urandom_range(1);
    far  = ($urandom_range(99) < far_share);
    key  = book * 2 + side;
    pool = far ? far_orders : near_orders;
    draw = $urandom_range(99);

    // ADD, or DELETE when the side or the order table is at its cap. The table is held at half
    // load, because the model cannot predict a TABLE_FULL.
    if (pool.count(
            key
        ) == 0 || (draw < 45 && pool.count(
            key
        ) < pool_cap && env.model.live_orders < ORD_ENTRIES / 2)) begin
      id    = new_id();
      price = far ? far_price(book, side) : near_price(book, side);
      qty   = 1 + $urandom_range(99);
      pool.add(key, id, side, price, qty);
      return beat(EV_ADD, book, side, id, price, qty);
    end
    id    = pool.pick(key);
    entry = pool.order[key][id];
    if (draw < 70) begin
      pool.remove(key, id);
      return beat(EV_DELETE, book, 0, id, 0, 0);
    end

    // CANCEL or EXECUTE, partial unless the order has one left
    if (draw < 90) begin
      qty = (entry.qty == 1 || $urandom_range(3) == 0) ? entry.qty :
          1 + $urandom_range(entry.qty - 2);
      if (qty == entry.qty) pool.remove(key, id);
      else pool.order[key][id].qty = entry.qty - qty;
      return beat((draw < 80) ? EV_CANCEL : EV_EXECUTE, book, 0, id, 0, qty);
    end

    // REPLACE to another level of the same kind
    price = far ? far_price(book, side) : near_price(book, side);
    qty = 1 + $urandom_range(99);
    pool.order[key][id].price = price;
    pool.order[key][id].qty = qty;
    return beat(EV_REPLACE, book, 0, id, price, qty);
  endfunction

  // Keep the feed full of other books' events while feeding is set
  bit feeding;

  task feed_background();
    while (feeding) begin
      while (env.feed.items.size() < 16) env.feed.push_beat(make_background());
      @(posedge env.vif.clk);
    end
  endtask

  // Set up a busy book, giving its trigger and the order cancelled behind it
  task set_up_slide_up(int unsigned book, output gob_event_t trigger,
                       output longint unsigned focus);
    longint unsigned id;
    int              price;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, id);
    for (int tick = 0; tick < bucket(); tick++) begin
      push_add(near_orders, book, SIDE_BID, base_of(book) + bid_window() + tick, 1, id);
    end
    price   = base_of(book) + bid_window() + 3 * bucket() + bucket() / 4;
    focus   = new_id();
    trigger = draft(EV_ADD, book, SIDE_BID, focus, price, 20);
  endtask

  task set_up_slide_down(int unsigned book, output gob_event_t trigger,
                         output longint unsigned focus);
    longint unsigned id;
    longint unsigned anchor;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, anchor);
    for (int tick = 0; tick < bucket(); tick++) begin
      push_add(near_orders, book, SIDE_BID, base_of(book) + bid_window() + tick, 20, id);
      if (tick == bucket() - 1) focus = id;
    end
    for (int tick = 1; tick <= bucket(); tick++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + bid_window() - tick, 1, id);
    end
    trigger = draft(EV_DELETE, book, 0, anchor, 0, 0);
    near_orders.remove(book * 2 + SIDE_BID, anchor);
  endtask

  task set_up_jump_empty(int unsigned book, bit side, output gob_event_t trigger,
                         output longint unsigned focus);
    longint unsigned id;
    longint unsigned anchor;
    int              price;
    if (side == SIDE_BID)
      push_add(near_orders, book, side, base_of(book) + bid_anchor(), 10, anchor);
    else push_add(near_orders, book, side, base_of(book) + ask_anchor(), 10, anchor);
    for (int tick = 0; tick < 4 * bucket(); tick++) begin
      if (side == SIDE_BID) price = base_of(book) + bid_window() - 1 - tick;
      else price = base_of(book) + ask_window() + 4 * bucket() + tick;
      push_add(far_orders, book, side, price, 20, id);
      if (tick == 0) focus = id;
    end
    trigger = draft(EV_DELETE, book, 0, anchor, 0, 0);
    near_orders.remove(book * 2 + side, anchor);
  endtask

  task set_up_jump_above(int unsigned book, output gob_event_t trigger,
                         output longint unsigned focus);
    longint unsigned id;
    int              price;
    for (int tick = 3 * bucket() - 1; tick >= 0; tick--) begin
      push_add(near_orders, book, SIDE_BID, base_of(book) + bid_window() + tick, 1, id);
    end
    price   = base_of(book) + bid_window() + 4 * bucket() + 1000;
    focus   = new_id();
    trigger = draft(EV_ADD, book, SIDE_BID, focus, price, 20);
  endtask

  // Slide down of a bid side whose cache ends short at the claim. Bucket 0 holds one level, and
  // the whole bucket below the window is far, so the slide moves levels behind the cache tail
  // into the window.
  task set_up_slide_fill(int unsigned book, output gob_event_t trigger,
                         output longint unsigned focus);
    longint unsigned id;
    longint unsigned anchor;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, anchor);
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_window() + bucket() - 2, 20, focus);
    for (int tick = 1; tick <= bucket(); tick++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + bid_window() - tick, 1, id);
    end
    for (int level = 0; level < 6; level++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + bid_window() - bucket() - 1 - 3 * level,
               1, id);
    end
    trigger = draft(EV_DELETE, book, 0, anchor, 0, 0);
    near_orders.remove(book * 2 + SIDE_BID, anchor);
  endtask

  // Side whose window holds only its anchor, with two levels in the next far bucket on the worse
  // side and 30 more beyond the window that a jump to them places. Deleting the anchor jumps the
  // window to a side of two window levels with far levels left.
  task set_up_jump_fill(int unsigned book, bit side, output gob_event_t trigger,
                        output longint unsigned focus);
    longint unsigned id;
    longint unsigned anchor;
    int              border;
    int              start;
    if (side == SIDE_BID) begin
      push_add(near_orders, book, side, base_of(book) + bid_anchor(), 10, anchor);
      border = bid_window() - 1;
      push_add(far_orders, book, side, base_of(book) + border - 3, 20, focus);
      push_add(far_orders, book, side, base_of(book) + border - 11, 7, id);
      start = drain_placed(side, border - 3);
      for (int level = 0; level < 30; level++) begin
        push_add(far_orders, book, side, base_of(book) + start - 1 - 2 * level, 3, id);
      end
    end else begin
      push_add(near_orders, book, side, base_of(book) + ask_anchor(), 10, anchor);
      border = ask_window() + WIN_TICKS;
      push_add(far_orders, book, side, base_of(book) + border + 3, 20, focus);
      push_add(far_orders, book, side, base_of(book) + border + 11, 7, id);
      start = drain_placed(side, border + 3);
      for (int level = 0; level < 30; level++) begin
        push_add(far_orders, book, side, base_of(book) + start + WIN_TICKS + 1 + 2 * level, 3, id);
      end
    end
    trigger = draft(EV_DELETE, book, 0, anchor, 0, 0);
    near_orders.remove(book * 2 + side, anchor);
  endtask

  // One slide or jump, or two slides or two jumps at once, with the other books busy
  task run_measure(string kind);
    gob_event_t      trigger       [$];
    longint unsigned focus         [$];
    int unsigned     busy_books    [$];
    bit              busy_sides    [$];
    bit              busy          [int unsigned];
    int unsigned     last_parked   [int unsigned];
    gob_event_t      one;
    longint unsigned id;
    longint unsigned slides_before;
    longint unsigned jumps_before;
    longint unsigned slides;
    longint unsigned jumps;
    longint unsigned longest;
    string           longest_name;
    longint          first_trigger;
    longint          last_trigger;
    longint          start;
    longint          stop;
    longint          released;
    longint          begin_wait;
    longint          slots;
    longint          drained;
    longint          own;
    int unsigned     parked_each;
    int unsigned     expect_slides;
    int unsigned     expect_jumps;
    int unsigned     limit;
    bit              jump;
    real             rate;

    books = (NUM_BOOKS < 64) ? NUM_BOOKS : 64;
    first_background = 2;
    program_books(books);
    fork
      env.exceptions.run_background(64);
    join_none
    fork
      watch_ports();
    join_none

    // Other books first, then the busy books
    $display("rc: %s with %0d%% of the other books' slots on far levels", kind, far_share);
    set_up_background(4, 6);
    expect_slides = 0;
    expect_jumps  = 1;
    case (kind)
      "slide_up": begin
        set_up_slide_up(0, one, id);
        expect_slides = 1;
        expect_jumps  = 0;
      end
      "slide_down": begin
        set_up_slide_down(0, one, id);
        expect_slides = 1;
        expect_jumps  = 0;
      end
      "jump_empty": set_up_jump_empty(0, SIDE_BID, one, id);
      "jump_above": set_up_jump_above(0, one, id);
      "two_jumps": begin
        set_up_jump_empty(0, SIDE_BID, one, id);
        trigger.push_back(one);
        focus.push_back(id);
        busy_books.push_back(0);
        busy_sides.push_back(SIDE_BID);
        set_up_jump_empty(1, SIDE_ASK, one, id);
        expect_jumps = 2;
      end
      "two_slides_fill": begin
        set_up_slide_fill(0, one, id);
        trigger.push_back(one);
        focus.push_back(id);
        busy_books.push_back(0);
        busy_sides.push_back(SIDE_BID);
        set_up_slide_fill(1, one, id);
        expect_slides = 2;
        expect_jumps  = 0;
      end
      "two_jumps_fill": begin
        set_up_jump_fill(0, SIDE_BID, one, id);
        trigger.push_back(one);
        focus.push_back(id);
        busy_books.push_back(0);
        busy_sides.push_back(SIDE_BID);
        set_up_jump_fill(1, SIDE_ASK, one, id);
        expect_jumps = 2;
      end
      default: tb_finish_fail({"unknown recentering kind ", kind});
    endcase
    trigger.push_back(one);
    focus.push_back(id);
    busy_books.push_back((trigger.size() > 1) ? 1 : 0);
    busy_sides.push_back((kind == "two_jumps" || kind == "two_jumps_fill") ? SIDE_ASK : SIDE_BID);
    jump  = (expect_jumps > 0);
    limit = jump ? RC_JUMP_LIMIT : RC_SLIDE_LIMIT;
    foreach (busy_books[index]) busy[busy_books[index]] = 1;
    env.feed.wait_done();
    env.quiesce();

    // Nothing may have recentered during the set-up
    read_recenters(slides_before, jumps_before);
    if (slides_before != 0 || jumps_before != 0) begin
      tb_error($sformatf(
               "rc: set-up recentered (%0d slides, %0d jumps)", slides_before, jumps_before));
    end

    // Triggers, then cancels of each busy book that park behind them
    watching = 1;
    foreach (trigger[index]) begin
      trigger[index] = restamp(trigger[index]);
      env.feed.push_beat(trigger[index]);
      if (trigger[index].etype == EV_ADD) begin
        near_orders.add(busy_books[index] * 2 + busy_sides[index], focus[index], busy_sides[index],
                        trigger[index].price, trigger[index].qty);
      end
    end
    parked_each = (trigger.size() > 1) ? 4 : 8;

    // Put other books' events between the triggers and the cancels, because events taken before
    // a book's queue is bound at the trigger are not parked
    repeat (RC_TRIGGER_STAGE + 4) env.feed.push_beat(make_background());
    foreach (trigger[index]) begin
      for (int step = 0; step < parked_each; step++) begin
        one = beat(EV_CANCEL, busy_books[index], 0, focus[index], 0, 1);
        env.feed.push_beat(one);
        last_parked[busy_books[index]] = one.seq;
      end
    end

    // Other books at full input rate until every engine has released its book
    feeding = 1;
    fork
      feed_background();
    join_none
    begin_wait = env.vif.cycle;
    released   = -1;
    while (released < 0) begin
      repeat (32) @(posedge env.vif.clk);
      read_recenters(slides, jumps);
      if (slides - slides_before >= expect_slides && jumps - jumps_before >= expect_jumps) begin
        released = env.vif.cycle;
      end else if (env.vif.cycle - begin_wait > 8 * limit) begin
        tb_error($sformatf("rc: no release %0d cycles after the trigger", 8 * limit));
        released = env.vif.cycle;
      end
    end
    repeat (200) @(posedge env.vif.clk);
    feeding = 0;
    env.feed.wait_done();
    env.quiesce();
    env.exceptions.stop_background();
    watching = 0;

    // Recentering counts and the longest trigger-to-release time
    read_recenters(slides, jumps);
    longest_name = jump ? RC_JUMP_MAX : RC_SLIDE_MAX;
    read_figure(longest_name, longest);
    $display("rc: %0d slides and %0d jumps, longest %s %0d cycles (target %0d)",
             slides - slides_before, jumps - jumps_before, jump ? "jump" : "slide", longest, limit);
    if (slides - slides_before != expect_slides || jumps - jumps_before != expect_jumps) begin
      tb_error($sformatf("rc: expected %0d slides and %0d jumps", expect_slides, expect_jumps));
    end
    if (longest == 0 || longest > limit) begin
      tb_error($sformatf(
               "rc: %s took %0d cycles, limit %0d", jump ? "jump" : "slide", longest, limit));
    end

    // Other books' slots from the first trigger's arrival to the last release
    first_trigger = taken_cycle(trigger[0].seq);
    last_trigger  = taken_cycle(trigger[trigger.size()-1].seq);
    if (first_trigger < 0 || last_trigger < 0) begin
      tb_error("rc: trigger beat not seen at the input");
      return;
    end
    start = first_trigger + RC_TRIGGER_STAGE;
    stop  = last_trigger + RC_TRIGGER_STAGE + longest;
    slots = other_slots(start, stop, busy);
    rate  = (stop > start) ? real'(slots) / real'(stop - start) : 0.0;
    $display("rc: other books took %0d slots in %0d cycles, %0.3f per cycle (target %0.2f)", slots,
             stop - start, rate, RC_OTHER_RATE);

    // Judge the rate over the cycles that the busy books' own beats left, because those beats
    // are part of the offered input and no cost of the recentering
    own  = busy_slots(start, stop, busy);
    rate = (stop - start > own) ? real'(slots) / real'(stop - start - own) : 0.0;
    $display("rc: the busy books' own beats took %0d of those slots, %0.3f per cycle of the rest",
             own, rate);
    if (rate < RC_OTHER_RATE) tb_error($sformatf("rc: other books at %0.3f slots per cycle", rate));

    // Replay of the parked cancels, reported beside the target
    foreach (busy_books[index]) begin
      int unsigned book;
      book = busy_books[index];
      if (update_cycle.exists(book) && update_cycle[book].exists(last_parked[book])) begin
        drained = update_cycle[book][last_parked[book]] - stop;
        $display("rc: book %0d published its last parked event %0d cycles after the last release",
                 book, drained);
      end else begin
        tb_error($sformatf("rc: no update of book %0d for its last parked event", book));
      end
    end

    // Publish every level that the recentering moved
    foreach (busy_books[index]) reveal(busy_books[index], busy_sides[index]);
    env.feed.wait_done();
  endtask

  // Latency with half of the traffic on far levels and no recentering
  task run_far_latency(int events);
    longint unsigned id;
    books            = (NUM_BOOKS < 64) ? NUM_BOOKS : 64;
    first_background = 0;
    program_books(books);
    fork
      env.exceptions.run_background(64);
    join_none

    // Eight fixed window levels per side keep far levels out of every view
    set_up_background(0, 8);
    for (int unsigned book = 0; book < books; book++) begin
      for (int side = 0; side < 2; side++) begin
        for (int level = 0; level < 8; level++) begin
          if (side == SIDE_BID)
            env.feed.push_beat(beat(
                               EV_ADD,
                               book,
                               side[0],
                               new_id(),
                               base_of(
                                   book
                               ) + bid_window() + bucket() + 1 + level,
                               1
                               ));
          else
            env.feed.push_beat(beat(
                               EV_ADD,
                               book,
                               side[0],
                               new_id(),
                               base_of(
                                   book
                               ) + ask_window() + 3 * bucket() - 2 - level,
                               1
                               ));
        end
      end
      if (env.feed.items.size() > 64) env.feed.wait_done();
    end
    env.feed.wait_done();
    env.quiesce();
    env.latency.enforce       = 1;
    env.latency.complete      = 1;
    env.feed.drain_after_both = 1;
    env.feed.push_drain();

    for (int remaining = events; remaining > 0; remaining--) begin
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      env.feed.push_beat(make_background());
      if (remaining % 5000 == 0) $display("rc: far-level latency, %0d events left", remaining);
    end
    env.feed.wait_done();
    env.exceptions.stop_background();
    check_no_recentering();
  endtask

  task check_no_recentering();
    longint unsigned slides;
    longint unsigned jumps;
    read_recenters(slides, jumps);
    $display("rc: %0d slides and %0d jumps", slides, jumps);
    if (slides != 0 || jumps != 0)
      tb_error("rc: traffic meant to stay inside the windows recentered");
  endtask

  // Evictions of sliding books while the other books insert far levels
  task run_evict_race();
    gob_event_t      trigger;
    longint unsigned focus;
    longint unsigned id;
    int unsigned     book;
    bit              side;

    books            = (NUM_BOOKS < 32) ? NUM_BOOKS : 32;
    first_background = 3;
    far_share        = 100;
    program_books(books);
    fork
      env.exceptions.run_background(64);
    join_none
    for (int unsigned book = first_background; book < books; book++) place_anchors(book);
    for (int round = 0; round < 3; round++) begin
      set_up_slide_up(round, trigger, focus);
      near_orders.add(round * 2 + SIDE_BID, focus, SIDE_BID, trigger.price, trigger.qty);
      env.feed.wait_done();
      env.quiesce();

      // Slide, and insert far levels of every other book right behind it
      env.feed.push_beat(restamp(trigger));
      for (int step = 0; step < 400; step++) begin
        book = first_background + step % (books - first_background);
        side = step[0];
        push_add(far_orders, book, side, far_price(book, side), 1 + $urandom_range(50), id);
        if (step % 64 == 0)
          push_add(far_orders, round, SIDE_BID, base_of(round) + bid_window() - 1 - step / 64, 3,
                   id);
      end
      env.feed.wait_done();
      env.quiesce();
      $display("rc: eviction round %0d done, %0d updates", round, env.strategy.received);
    end
    check_recentered(3, 0);

    // Delete every level from the best, so that each one is published
    for (int unsigned book = 0; book < books; book++) begin
      for (int side = 0; side < 2; side++) reveal(book, side[0]);
    end
    env.feed.wait_done();
    env.exceptions.stop_background();
  endtask

  task check_recentered(int unsigned min_slides, int unsigned min_jumps);
    longint unsigned slides;
    longint unsigned jumps;
    read_recenters(slides, jumps);
    $display("rc: %0d slides and %0d jumps", slides, jumps);
    if (slides < min_slides || jumps < min_jumps) begin
      tb_error($sformatf("rc: expected at least %0d slides and %0d jumps", min_slides, min_jumps));
    end
  endtask

  // Delete one side's orders best first, window and far alike
  task reveal(int unsigned book, bit side);
    longint unsigned ids   [$];
    int              prices[$];
    int unsigned     key;
    int              best;
    int              pick;
    gob_shadow       pool;
    key = book * 2 + side;
    for (int index = 0; index < near_orders.count(key); index++) begin
      ids.push_back(near_orders.ids[key][index]);
      prices.push_back(near_orders.order[key][ids[$]].price);
    end
    for (int index = 0; index < far_orders.count(key); index++) begin
      ids.push_back(far_orders.ids[key][index]);
      prices.push_back(far_orders.order[key][ids[$]].price);
    end
    while (ids.size() > 0) begin
      pick = 0;
      best = prices[0];
      foreach (prices[index]) begin
        if ((side == SIDE_BID) ? prices[index] > best : prices[index] < best) begin
          best = prices[index];
          pick = index;
        end
      end
      pool = near_orders.live(key, ids[pick]) ? near_orders : far_orders;
      pool.remove(key, ids[pick]);
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      env.feed.push_beat(beat(EV_DELETE, book, 0, ids[pick], 0, 0));
      ids.delete(pick);
      prices.delete(pick);
    end
  endtask

  // A park queue that fills behind a long jump, then drains
  task run_park_full();
    gob_event_t      trigger       [2];
    longint unsigned focus         [2];
    longint unsigned stalls_before;
    longint unsigned stalls;
    int unsigned     parked;

    books            = (NUM_BOOKS < 4) ? NUM_BOOKS : 4;
    first_background = 2;
    program_books(books);
    fork
      env.exceptions.run_background(64);
    join_none
    set_up_jump_empty(0, SIDE_BID, trigger[0], focus[0]);
    set_up_jump_empty(1, SIDE_ASK, trigger[1], focus[1]);
    env.feed.wait_done();
    env.quiesce();
    env.csr.read_counter("STALL_PARK_FULL", stalls_before);

    // Two jumps at once, then more events of the first book than its queue holds
    env.feed.push_beat(restamp(trigger[0]));
    env.feed.push_beat(restamp(trigger[1]));
    parked = PARK_DEPTH + PARK_DEPTH / 2 + 64;
    for (int step = 0; step < parked; step++) begin
      int unsigned key;
      longint unsigned id;
      key = SIDE_BID;
      id  = far_orders.ids[key][step%far_orders.count(key)];
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      if (far_orders.order[key][id].qty > 1) begin
        far_orders.order[key][id].qty--;
        env.feed.push_beat(beat(EV_CANCEL, 0, 0, id, 0, 1));
      end else begin
        push_add(far_orders, 0, SIDE_BID, far_orders.order[key][id].price, 5, id);
      end
    end
    env.feed.wait_done();
    env.quiesce();
    env.exceptions.stop_background();
    env.csr.read_counter("STALL_PARK_FULL", stalls);
    $display("rc: %0d events behind the jump, %0d cycles stalled on a full park queue (depth %0d)",
             parked, stalls - stalls_before, PARK_DEPTH);
    if (stalls == stalls_before) tb_error("rc: the park queue never filled");
    check_recentered(0, 2);

    // Publish every level of both jumped sides
    reveal(0, SIDE_BID);
    reveal(1, SIDE_ASK);
    env.feed.wait_done();
  endtask

  // Far levels on every book side until the far store refuses one
  task run_far_full();
    int unsigned     limit;
    int unsigned     added;
    int unsigned     far_full;
    int unsigned     word;
    longint unsigned counted;
    longint unsigned id;
    gob_model_exc_t  seen;
    bit              used     [int unsigned][int];
    int unsigned     book;
    bit              side;
    int              price;
    int unsigned     key;
    int              position;

    // The drops depend on the far store's hash, so only the replay can judge them
    if (!env.far_replay) tb_finish_fail("far_full must run with +far_replay");

    books            = NUM_BOOKS;
    first_background = 0;
    program_books(books);
    for (int unsigned book = 0; book < books; book++) place_anchors(book);
    env.feed.wait_done();
    env.quiesce();
    limit = FAR_BANKS * FAR_ROWS * FAR_WAYS + 64;
    env.csr.write(reg_addr("IRQ_MASK"), reg_addr("IRQ_EXCQ_MASK"));

    // One new far level per cycle, stopping at the first exception
    while (added < limit && !env.vif.irq) begin
      if (env.feed.items.size() < 2) begin
        book = added % books;
        side = (added / books) % 2;
        key  = book * 2 + side;
        do price = far_price(book, side); while (used.exists(key) && used[key].exists(price));
        used[key][price] = 1;
        push_add(far_orders, book, side, price, 1 + $urandom_range(99), id);
        added++;
        if (added % 256 == 0) $display("far_full: %0d far levels offered", added);
      end else begin
        @(posedge env.vif.clk);
      end
    end
    env.feed.wait_done();
    env.quiesce();
    $display("far_full: %0d far levels offered, far store of %0d entries", added,
             FAR_BANKS * FAR_ROWS * FAR_WAYS);

    // Every entry is FAR_FULL, or TABLE_FULL for the replay to judge
    env.exceptions.drain();
    far_full = 0;
    foreach (env.exceptions.collected[index]) begin
      seen = env.exceptions.collected[index];
      if (seen.reason == EXC_FAR_FULL) begin
        far_full++;
        foreach (env.feed.log[entry]) if (env.feed.log[entry].seq == seen.seq) position = entry;
        $display("far_full: FAR_FULL on book %0d seq %0d at beat %0d, %0.1f%% of the far store",
                 seen.book, seen.seq, position + 1,
                 100.0 * (position + 1) / (FAR_BANKS * FAR_ROWS * FAR_WAYS));
        env.csr.write(reg_addr("BOOK_SEL"), seen.book);
        env.csr.read(reg_addr("BOOK_STATE"), word);
        if ((word & reg_addr("BOOK_STATE_STATE_MASK")) != ST_STALE) begin
          tb_error($sformatf("far_full: book %0d not STALE after FAR_FULL", seen.book));
        end
      end else if (seen.reason != EXC_TABLE_FULL) begin
        tb_error({"far_full: unexpected exception ", seen.reason.name()});
      end
    end
    if (far_full == 0) tb_error($sformatf("far_full: no FAR_FULL after %0d far levels", added));
    env.csr.read_counter("EXC_FAR_FULL", counted);
    if (counted != far_full)
      tb_error($sformatf("far_full: EXC_FAR_FULL reads %0d, %0d popped", counted, far_full));

    // Delete every level from the best, so that a level lost without FAR_FULL is seen
    for (int unsigned book = 0; book < books; book++) begin
      for (int side = 0; side < 2; side++) reveal(book, side[0]);
    end
    env.feed.wait_done();
    $display("far_full: every level deleted from the best");
  endtask

  // Random traffic with recentering
  function int clamp_offset(int offset);
    if (offset < 0) return 0;
    if (offset > RANGE_TICKS - 1) return RANGE_TICKS - 1;
    return offset;
  endfunction

  function int rc_price(int unsigned book, bit side);
    int unsigned key;
    int          offset;
    key = book * 2 + side;
    if ($urandom_range(9) == 0) begin
      offset = center[key] + ($urandom_range(1) ? 1 : -1) * int'($urandom_range(2000, 300));
    end else if (side == SIDE_BID) begin
      offset = center[key] - int'($urandom_range(bucket()));
    end else begin
      offset = center[key] + int'($urandom_range(bucket()));
    end
    return base_of(book) + clamp_offset(offset);
  endfunction

  function void walk(int unsigned key);
    if ($urandom_range(19) == 0) drift[key] = -drift[key];
    center[key] = center[key] + drift[key] * int'($urandom_range(bucket() / 4));
    if (center[key] < 400 || center[key] > RANGE_TICKS - 400) begin
      drift[key]  = -drift[key];
      center[key] = (center[key] < 400) ? 400 : RANGE_TICKS - 400;
    end
  endfunction

  function void start_walks();
    for (int unsigned key = 0; key < 2 * books; key++) begin
      center[key] = 6000 + int'($urandom_range(2000));
      drift[key]  = $urandom_range(1) ? 1 : -1;
    end
  endfunction

  // Order of a side farthest from where its prices now are
  function longint unsigned stale_order(int unsigned key);
    longint unsigned id;
    longint unsigned chosen;
    int              distance;
    int              widest;
    widest = -1;
    for (int index = 0; index < near_orders.count(key); index++) begin
      id       = near_orders.ids[key][index];
      distance = near_orders.order[key][id].price - base_of(key / 2) - center[key];
      if (distance < 0) distance = -distance;
      if (distance > widest) begin
        widest = distance;
        chosen = id;
      end
    end
    return chosen;
  endfunction

  // CLEAR a book, or count down the beats of a building book and send its LIVE. The usual mix
  // stands in for the snapshot, so a side may be rebuilt far from where it was.
  function bit make_rc_rebuild(int unsigned book, output gob_event_t result);
    if (rebuild_permille == 0) return 0;
    if (snapshot_left.exists(book)) begin
      if (snapshot_left[book] == 0) begin
        snapshot_left.delete(book);
        result = beat(EV_LIVE, book, 0, 0, 0, 0);
        return 1;
      end
      snapshot_left[book]--;
      return 0;
    end
    if ($urandom_range(999) < rebuild_permille && snapshot_left.num() < 4) begin
      near_orders.clear(book * 2);
      near_orders.clear(book * 2 + 1);
      snapshot_left[book] = 4 + $urandom_range(40);
      rebuilds++;
      result = beat(EV_CLEAR, book, 0, 0, 0, 0);
      return 1;
    end
    return 0;
  endfunction

  // Skip sequence numbers before a beat now and then, never inside a run of prepared beats
  function gob_event_t make_rc_random();
    gob_event_t result;
    bit         prepared;
    prepared = pending.size() > 0;
    result   = make_rc_event();
    if (gap_permille != 0 && !prepared && pending.size() == 0 && $urandom_range(
            999
        ) < gap_permille) begin
      seq        = seq + 1 + $urandom_range(9);
      result.seq = seq - 1;
    end
    return result;
  endfunction

  function gob_event_t make_rc_event();
    int unsigned      book;
    int unsigned      key;
    bit               side;
    int               draw;
    int               price;
    int unsigned      qty;
    longint unsigned  id;
    gob_model_order_t entry;
    gob_event_t       result;

    if (pending.size() > 0) return pending.pop_front();
    book = next_book(30);
    if (make_rc_rebuild(book, result)) return result;
    side = $urandom_range(1);
    key  = book * 2 + side;
    walk(key);
    draw = $urandom_range(199);

    // Empty the side and move its prices far away
    if (draw == 0 && near_orders.count(key) > 0) begin
      while (near_orders.count(
          key
      ) > 0) begin
        id = near_orders.ids[key][0];
        near_orders.remove(key, id);
        pending.push_back(beat(EV_DELETE, book, 0, id, 0, 0));
      end
      center[key] = center[key] + ($urandom_range(1) ? 1 : -1) * int'($urandom_range(3000, 500));
      if (center[key] < 400) center[key] = 400;
      if (center[key] > RANGE_TICKS - 400) center[key] = RANGE_TICKS - 400;
      return pending.pop_front();
    end

    draw = draw / 2;
    if (draw >= 95) return make_rc_error(book);
    if (near_orders.count(key) == 0 || (draw < 40 && near_orders.total < load_cap)) begin
      id    = new_id();
      price = rc_price(book, side);
      qty   = 1 + $urandom_range(999);
      near_orders.add(key, id, side, price, qty);
      return beat(EV_ADD, book, side, id, price, qty);
    end
    id    = ($urandom_range(1) == 0) ? stale_order(key) : near_orders.pick(key);
    entry = near_orders.order[key][id];
    if (draw < 65) begin
      near_orders.remove(key, id);
      return beat(EV_DELETE, book, 0, id, 0, 0);
    end
    if (draw < 82) begin
      qty = (entry.qty == 1 || $urandom_range(1) == 0) ? entry.qty :
          1 + $urandom_range(entry.qty - 2);
      if (qty == entry.qty) near_orders.remove(key, id);
      else near_orders.order[key][id].qty = entry.qty - qty;
      return beat(($urandom_range(1) == 0) ? EV_CANCEL : EV_EXECUTE, book, 0, id, 0, qty);
    end
    price = rc_price(book, side);
    qty = 1 + $urandom_range(999);
    near_orders.order[key][id].price = price;
    near_orders.order[key][id].qty = qty;
    result = beat(EV_REPLACE, book, 0, id, price, qty);
    return result;
  endfunction

  // A deliberate fault that changes no live order
  function gob_event_t make_rc_error(int unsigned book);
    case ($urandom_range(
        5
    ))
      0: return beat(EV_CANCEL, book, 0, new_id(), 0, 5);
      1: return beat(EV_DELETE, book, 0, new_id(), 0, 0);
      2:
      return beat(EV_ADD, book, 0, new_id(), base_of(book) + RANGE_TICKS + $urandom_range(99), 5);
      3: return beat(EV_ADD, book, 1, new_id(), base_of(book) - 1 - $urandom_range(99), 5);
      4: return beat(EV_REPLACE, book, 0, new_id(), base_of(book) + center[book*2], 5);
      default: return beat(8 + $urandom_range(7), book, 0, new_id(), 0, 1);
    endcase
  endfunction

  task run_rc_random(int events, int book_count);
    int remaining;
    int half;
    int phase;
    int ready;
    int previous;

    books            = book_count;
    previous         = 100;
    first_background = 0;
    noise            = 1;
    if (!$value$plusargs("rebuild=%d", rebuild_permille)) rebuild_permille = 0;
    if (!$value$plusargs("gap=%d", gap_permille)) gap_permille = 0;
    load_cap = (ORD_ENTRIES / 2 < 64 * books) ? ORD_ENTRIES / 2 : 64 * books;
    program_books(books);
    start_walks();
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

          // With the latency checked, the direct path holds again once the output has drained
          if (ready == 100 && previous != 100 && env.feed.drain_after_both) env.feed.push_drain();
          previous = ready;
        end
        while (remaining > 0 && env.feed.items.size() < 16) begin
          env.feed.push_beat(make_rc_random());
          remaining--;
        end
        @(posedge env.vif.clk);
        if (remaining % 2000 == 0) begin
          $display("rc_random: part %0d, %0d beats left, %0d updates", part, remaining,
                   env.strategy.received);
        end
      end

      // Count this part's recentering, then reset under traffic once
      if (part == 0) begin
        check_recentered(1, 1);
        repeat ($urandom_range(20)) @(posedge env.vif.clk);
        env.exceptions.stop_background();
        $display("rc_random: reset under traffic at cycle %0d", env.vif.cycle);
        env.feed.flush();
        pending.delete();
        snapshot_left.delete();
        env.reset_block(4);
        env.feed.push_ready(100);
        if (previous != 100 && env.feed.drain_after_both) env.feed.push_drain();
        previous = 100;
        near_orders.reset();
        program_books(books);
        start_walks();
        env.exceptions.pause = 0;
      end
    end
    env.feed.wait_done();
    env.exceptions.stop_background();
    check_recentered(1, 1);
    if (rebuild_permille != 0) $display("rc_random: %0d rebuilds started", rebuilds);
  endtask

  // Window orders of each short bid side, worst first
  longint unsigned window_ids[int unsigned][$];

  // Bid side of six window levels and 12 far levels, two in each of six far buckets below the
  // window, so that every pull of the side has to scan several buckets
  task set_up_pull_side(int unsigned book, bit bottom);
    longint unsigned anchor;
    longint unsigned id;
    int              price;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, anchor);
    for (int level = 5; level >= 1; level--) begin
      if (bottom) price = base_of(book) + bid_window() + 5 - level;
      else price = base_of(book) + bid_anchor() - level;
      push_add(near_orders, book, SIDE_BID, price, 5 + level, id);
      window_ids[book].push_back(id);
    end
    window_ids[book].push_back(anchor);
    for (int far_bucket = 0; far_bucket < 6; far_bucket++) begin
      price = base_of(book) + bid_window() - 1 - FAR_BUCKET_TICKS * far_bucket;
      push_add(far_orders, book, SIDE_BID, price - 3, 1 + $urandom_range(40), id);
      push_add(far_orders, book, SIDE_BID, price - 40, 1 + $urandom_range(40), id);
    end
  endtask

  // Delete the worst window levels of a short bid side
  function void delete_window(int unsigned book, int count);
    longint unsigned id;
    repeat (count) begin
      id = window_ids[book].pop_front();
      near_orders.remove(book * 2 + SIDE_BID, id);
      env.feed.push_beat(beat(EV_DELETE, book, 0, id, 0, 0));
    end
  endfunction

  // A bid ADD kept in the window shadow, for a trigger
  function void add_trigger(int unsigned book, int price);
    longint unsigned id;
    push_add(near_orders, book, SIDE_BID, price, 20, id);
  endfunction

  // Views held by late far pulls since the last read
  task read_late(output longint unsigned value);
    env.csr.read_counter("PULL_LATE", value);
  endtask

  // Slides and jumps while far pulls of other books are queued and held. Books 2 to 4 each
  // queue one pull, and books 5 and 6 each hold their view with a pull that waits behind them.
  // The recentered book is book 0, whose own pull is queued fourth, or book 6, whose held pull
  // waits last, or both.
  task run_pull_queue(string kind);
    int unsigned     queued_books  [$];
    int unsigned     held_books    [$];
    int unsigned     busy_books    [$];
    bit              busy          [int unsigned];
    int unsigned     target;
    int unsigned     held_target;
    longint unsigned anchor;
    longint unsigned slides_before;
    longint unsigned jumps_before;
    longint unsigned late_before;
    longint unsigned waits_before;
    longint unsigned slides;
    longint unsigned jumps;
    longint unsigned late;
    longint unsigned waits;
    longint unsigned slide_max;
    longint unsigned jump_max;
    longint          trigger_cycle [$];
    int unsigned     trigger_seq   [$];
    longint          begin_wait;
    longint          start;
    longint          stop;
    longint          slots;
    int unsigned     expect_slides;
    int unsigned     expect_jumps;
    int unsigned     limit;
    bit              target_slides;
    bit              target_jumps;
    bit              held_jumps;
    bit              held_slides;
    bit              bottom;
    real             rate;

    books            = (NUM_BOOKS < 64) ? NUM_BOOKS : 64;
    first_background = 7;
    target           = 0;
    held_target      = 6;
    queued_books     = '{2, 3, 4};
    held_books       = '{5, 6};
    program_books(books);
    fork
      env.exceptions.run_background(64);
    join_none
    fork
      watch_ports();
    join_none

    // Which books recenter, and how
    target_slides = (kind == "slide_up" || kind == "slide_down" || kind == "slide_jump");
    target_jumps  = (kind == "jump_above" || kind == "two_jumps");
    held_jumps    = (kind == "jump_held" || kind == "two_jumps" || kind == "slide_jump");
    held_slides   = (kind == "slide_held");
    bottom        = (kind == "slide_down");
    if (!target_slides && !target_jumps && !held_jumps && !held_slides) begin
      tb_finish_fail({"unknown pull queue kind ", kind});
    end
    expect_slides = int'(target_slides) + int'(held_slides);
    expect_jumps  = int'(target_jumps) + int'(held_jumps);
    if (target_slides || target_jumps) busy_books.push_back(target);
    if (held_jumps || held_slides) busy_books.push_back(held_target);
    foreach (busy_books[index]) busy[busy_books[index]] = 1;
    limit = (expect_jumps > 0) ? RC_JUMP_LIMIT : RC_SLIDE_LIMIT;

    // Set up the other books, then the short sides, and let their first pulls merge
    $display("rc: %s behind queued and held far pulls, %0d%% of the other books' slots far", kind,
             far_share);
    set_up_background(4, 6);
    set_up_pull_side(target, bottom);
    foreach (queued_books[index]) set_up_pull_side(queued_books[index], 0);
    foreach (held_books[index]) set_up_pull_side(held_books[index], 0);
    env.feed.wait_done();
    env.quiesce();
    read_recenters(slides_before, jumps_before);
    if (slides_before != 0 || jumps_before != 0) begin
      tb_error($sformatf(
               "rc: set-up recentered (%0d slides, %0d jumps)", slides_before, jumps_before));
    end
    read_late(late_before);
    env.csr.read_counter("TRIG_WAIT", waits_before);

    // Queue one pull on each of books 2 to 4, then the target's own pull, then hold two views
    watching = 1;
    foreach (queued_books[index]) delete_window(queued_books[index], 1);
    if (bottom) begin
      // Delete the anchor, which leaves the best in bucket 0 and asks for the pull too
      anchor = window_ids[target].pop_back();
      near_orders.remove(target * 2 + SIDE_BID, anchor);
      trigger_seq.push_back(seq);
      env.feed.push_beat(beat(EV_DELETE, target, 0, anchor, 0, 0));
    end else if (target_slides || target_jumps) begin
      delete_window(target, 1);
    end
    foreach (held_books[index]) delete_window(held_books[index], 4);

    // Triggers right behind them
    if (target_slides && !bottom) begin
      trigger_seq.push_back(seq);
      add_trigger(target, base_of(target) + bid_window() + 3 * bucket() + bucket() / 4);
    end
    if (target_jumps) begin
      trigger_seq.push_back(seq);
      add_trigger(target, base_of(target) + bid_window() + 4 * bucket() + 1000);
    end
    if (held_slides) begin
      trigger_seq.push_back(seq);
      add_trigger(held_target, base_of(held_target) + bid_window() + 3 * bucket() + bucket() / 4);
    end
    if (held_jumps) begin
      delete_window(held_target, 1);
      trigger_seq.push_back(seq);
      delete_window(held_target, 1);
    end

    // Other books at full input rate until every engine has released its book
    feeding = 1;
    fork
      feed_background();
    join_none
    begin_wait = env.vif.cycle;
    forever begin
      repeat (32) @(posedge env.vif.clk);
      read_recenters(slides, jumps);
      if (slides - slides_before >= expect_slides && jumps - jumps_before >= expect_jumps) break;
      if (env.vif.cycle - begin_wait > 8 * limit) begin
        tb_error($sformatf("rc: no release %0d cycles after the triggers", 8 * limit));
        break;
      end
    end
    repeat (200) @(posedge env.vif.clk);
    feeding = 0;
    env.feed.wait_done();
    env.quiesce();
    watching = 0;

    // Counts, holds and the longest trigger-to-release times
    read_recenters(slides, jumps);
    read_late(late);
    env.csr.read_counter("TRIG_WAIT", waits);
    read_figure(RC_SLIDE_MAX, slide_max);
    read_figure(RC_JUMP_MAX, jump_max);
    $display(
        "rc: %0d slides and %0d jumps, longest slide %0d and jump %0d cycles (limits %0d, %0d)",
        slides - slides_before, jumps - jumps_before, slide_max, jump_max, RC_SLIDE_LIMIT,
        RC_JUMP_LIMIT);
    $display("rc: %0d views held by late pulls, %0d cycles of trigger wait", late - late_before,
             waits - waits_before);
    if (late == late_before) $display("rc: note that no view was held, so no pull was late");
    if (slides - slides_before != expect_slides || jumps - jumps_before != expect_jumps) begin
      tb_error($sformatf("rc: expected %0d slides and %0d jumps", expect_slides, expect_jumps));
    end
    if (expect_slides > 0 && (slide_max == 0 || slide_max > RC_SLIDE_LIMIT)) begin
      tb_error($sformatf("rc: slide took %0d cycles, limit %0d", slide_max, RC_SLIDE_LIMIT));
    end
    if (expect_jumps > 0 && (jump_max == 0 || jump_max > RC_JUMP_LIMIT)) begin
      tb_error($sformatf("rc: jump took %0d cycles, limit %0d", jump_max, RC_JUMP_LIMIT));
    end

    // Other books' slots from the first trigger's arrival to the last release
    foreach (trigger_seq[index]) trigger_cycle.push_back(taken_cycle(trigger_seq[index]));
    foreach (trigger_cycle[index]) begin
      if (trigger_cycle[index] < 0) begin
        tb_error("rc: trigger beat not seen at the input");
        return;
      end
    end
    start = trigger_cycle[0] + RC_TRIGGER_STAGE;
    stop  = trigger_cycle[trigger_cycle.size()-1] + RC_TRIGGER_STAGE
        + ((slide_max > jump_max) ? slide_max : jump_max);
    slots = other_slots(start, stop, busy);
    rate = (stop > start) ? real'(slots) / real'(stop - start) : 0.0;
    $display("rc: other books took %0d slots in %0d cycles, %0.3f per cycle (target %0.2f)", slots,
             stop - start, rate, RC_OTHER_RATE);
    if (rate < RC_OTHER_RATE) tb_error($sformatf("rc: other books at %0.3f slots per cycle", rate));

    // Publish every level of the short sides
    reveal(target, SIDE_BID);
    foreach (queued_books[index]) reveal(queued_books[index], SIDE_BID);
    foreach (held_books[index]) reveal(held_books[index], SIDE_BID);
    env.feed.wait_done();
    env.exceptions.stop_background();
  endtask

  // Throughput mix with every price inside its window. The bids of a book lie in one window
  // bucket and its asks in the next, so a placed window always has its best in an inner bucket,
  // also when a side empties and is placed again.
  function int inside_price(int unsigned book, bit side);
    int low;
    low = (8000 / bucket()) * bucket() + ((side == SIDE_ASK) ? bucket() : 0);
    return base_of(book) + low + $urandom_range(bucket() - 1);
  endfunction

  function gob_event_t make_inside_add(int unsigned book);
    longint unsigned id;
    bit              side;
    int              price;
    int unsigned     qty;
    id    = new_id();
    side  = $urandom_range(1);
    price = inside_price(book, side);
    qty   = 1 + $urandom_range(999);
    shadow.add(book, id, side, price, qty);
    return beat(EV_ADD, book, side, id, price, qty);
  endfunction

  function gob_event_t make_inside_replace(int unsigned book);
    longint unsigned id;
    int              price;
    int unsigned     qty;
    if (shadow.count(book) == 0) return make_inside_add(book);
    id    = shadow.pick(book);
    price = inside_price(book, shadow.order[book][id].side);
    qty   = 1 + $urandom_range(999);
    shadow.order[book][id].price = price;
    shadow.order[book][id].qty   = qty;
    return beat(EV_REPLACE, book, 0, id, price, qty);
  endfunction

  // Mix of the throughput target, 40/25/15/15/5 with 30% on the same book
  function gob_event_t make_inside(int unsigned target, ref longint mix[int]);
    int unsigned book;
    int          draw;
    int          full;
    gob_event_t  result;
    book = next_book(30);
    draw = $urandom_range(99);

    // Hold the load near the target through the share of full removals
    full = 50 + (int'(shadow.total) - int'(target)) / 4;
    if (full < 0) full = 0;
    if (full > 100) full = 100;
    if (draw < 40) result = make_inside_add(book);
    else if (shadow.count(book) == 0) result = make_inside_add(book);
    else if (draw < 65) result = make_delete(book);
    else if (draw < 80) result = make_reduce(EV_CANCEL, book, full);
    else if (draw < 95) result = make_reduce(EV_EXECUTE, book, full);
    else result = make_inside_replace(book);
    mix[result.etype]++;
    return result;
  endfunction

  task run_throughput_inside(int events, int ready_percent);
    int unsigned target;
    int          remaining;
    int          same;
    int unsigned previous;
    longint      mix       [int];
    real         rate;
    string       names     [int];

    books = NUM_BOOKS;
    program_books(books);
    target = ORD_ENTRIES * 3 / 4;
    names = '{
        EV_ADD: "add",
        EV_DELETE: "delete",
        EV_CANCEL: "cancel",
        EV_EXECUTE: "execute",
        EV_REPLACE: "replace"
    };

    // Pre-fill the order table to 75%
    $display("throughput_inside: pre-filling %0d orders", target);
    while (shadow.total < target) begin
      if (env.feed.items.size() < 16)
        env.feed.push_beat(make_inside_add($urandom_range(books - 1)));
      else @(posedge env.vif.clk);
    end
    env.feed.wait_done();
    env.quiesce();
    check_no_recentering();

    // Measured run with random output backpressure
    env.feed.push_ready(ready_percent);
    env.feed.start_window();
    remaining = events;
    same      = 0;
    previous  = last_book;
    while (remaining > 0) begin
      while (remaining > 0 && env.feed.items.size() < 16) begin
        env.feed.push_beat(make_inside(target, mix));
        if (last_book == previous) same++;
        previous = last_book;
        remaining--;
      end
      @(posedge env.vif.clk);
      if (remaining % 20000 == 0 && remaining > 0) begin
        $display("throughput_inside: %0d events left, %0d orders live", remaining, shadow.total);
      end
    end
    env.feed.wait_done();
    rate = real'(env.feed.slots) / real'(env.feed.last_accept - env.feed.first_offer + 1);

    // Mix as sent, then the rate and the recentering counts
    foreach (names[etype]) begin
      $display("throughput_inside: %s %5.2f%%", names[etype], 100.0 * mix[etype] / events);
    end
    $display("throughput_inside: same book as the last event %5.2f%%, table load %0.1f%%",
             100.0 * same / events, 100.0 * shadow.total / ORD_ENTRIES);
    $display("throughput_inside: %0.4f slots per cycle over %0d events (target 0.97)", rate,
             env.feed.accepted);
    if (rate < 0.97) tb_error($sformatf("throughput_inside: %0.4f slots per cycle", rate));
    if (env.model.recenter_events != 0) begin
      tb_error($sformatf(
               "throughput_inside: the model saw %0d events that need a recentering",
               env.model.recenter_events
               ));
    end
    check_no_recentering();
  endtask

  // Windows drained to their far levels while far pulls of other books are queued. Each side
  // holds one order per level, and the test follows every window by the placement rules of the
  // specification, so that it knows exactly how many slides and jumps the block must count.
  // A book that recenters gets no event until its release is due, and at most two recenterings
  // are planned at once. A third would wait for an engine without parking its book, and the
  // events sent meanwhile would change the state that the engine reads.
  typedef struct {
    int unsigned book;
    int unsigned seq;
    longint      limit;
    longint      taken;
  } gob_drain_run_t;

  gob_drain_run_t  drain_runs                    [$];
  int unsigned     drain_last_seq;
  gob_shadow       drain_orders;
  int              drain_start[int unsigned];
  bit              drain_probe[int unsigned];
  bit              drain_used[int unsigned][int];
  longint          drain_pushed;
  longint unsigned drain_slides;
  longint unsigned drain_jumps;
  longint unsigned drain_fresh;
  int unsigned     drain_window_cap;
  int unsigned     drain_far_cap;
  int unsigned     drain_order_cap;
  int              drain_margin;

  function int drain_offset(int unsigned key, longint unsigned id);
    return drain_orders.order[key][id].price - int'(base_of(key / 2));
  endfunction

  function int drain_price(int unsigned key, int offset);
    return int'(base_of(key / 2)) + offset;
  endfunction

  // Window start that placement gives for a best offset, clamped to the range
  function int drain_placed(bit side, int best);
    int start;
    start = (best / bucket()) * bucket() - ((side == SIDE_BID) ? 2 : 1) * bucket();
    if (start < 0) start = 0;
    if (start > int'(RANGE_TICKS - WIN_TICKS)) start = RANGE_TICKS - WIN_TICKS;
    return start;
  endfunction

  function bit drain_inside(int unsigned key, int offset);
    return offset >= drain_start[key] && offset < drain_start[key] + int'(WIN_TICKS);
  endfunction

  function bit drain_worse(int unsigned key, longint unsigned first, longint unsigned second);
    if (key[0] == SIDE_BID) return drain_offset(key, first) < drain_offset(key, second);
    return drain_offset(key, first) > drain_offset(key, second);
  endfunction

  // Orders of a side inside or outside its window, worst first
  function void drain_split(int unsigned key, bit in_window, ref longint unsigned chosen[$]);
    longint unsigned id;
    longint unsigned held;
    int              place;
    chosen.delete();
    for (int index = 0; index < drain_orders.count(key); index++) begin
      id = drain_orders.ids[key][index];
      if (drain_inside(key, drain_offset(key, id)) != in_window) continue;
      chosen.push_back(id);

      // Sort as it goes, lower bids and higher asks first
      place = chosen.size() - 1;
      while (place > 0 && drain_worse(
          key, chosen[place], chosen[place-1]
      )) begin
        held            = chosen[place-1];
        chosen[place-1] = chosen[place];
        chosen[place]   = held;
        place--;
      end
    end
  endfunction

  function int drain_best(int unsigned key);
    int best;
    int offset;
    best = -1;
    for (int index = 0; index < drain_orders.count(key); index++) begin
      offset = drain_offset(key, drain_orders.ids[key][index]);
      if (best < 0 || ((key[0] == SIDE_BID) ? offset > best : offset < best)) best = offset;
    end
    return best;
  endfunction

  function bit drain_free(int unsigned key, int low, int high, output int offset);
    offset = 0;
    if (low < 0) low = 0;
    if (high > int'(RANGE_TICKS) - 1) high = RANGE_TICKS - 1;
    if (high < low) return 0;
    for (int tries = 0; tries < 8; tries++) begin
      offset = low + int'($urandom_range(high - low));
      if (!(drain_used.exists(key) && drain_used[key].exists(offset))) return 1;
    end
    return 0;
  endfunction

  function void drain_push(gob_event_t made);
    env.feed.push_beat(made);
    drain_last_seq = made.seq;
    drain_pushed++;
  endfunction

  function void drain_add(int unsigned key, int offset);
    longint unsigned id;
    int unsigned     qty;
    id  = new_id();
    qty = 1 + $urandom_range(99);
    drain_orders.add(key, id, key[0], drain_price(key, offset), qty);
    drain_used[key][offset] = 1;
    drain_push(beat(EV_ADD, key / 2, key[0], id, drain_price(key, offset), qty));
  endfunction

  function void drain_delete(int unsigned key, longint unsigned id);
    drain_used[key].delete(drain_offset(key, id));
    drain_orders.remove(key, id);
    drain_push(beat(EV_DELETE, key / 2, 0, id, 0, 0));
  endfunction

  function bit drain_room();
    return drain_orders.total < drain_order_cap;
  endfunction

  // Note a planned recentering, triggered by the beat just queued
  function void drain_block(int unsigned key, bit jump);
    gob_drain_run_t run;
    run.book  = key / 2;
    run.seq   = drain_last_seq;
    run.limit = RC_TRIGGER_STAGE + (jump ? RC_JUMP_LIMIT : RC_SLIDE_LIMIT) + 32;
    run.taken = -1;
    drain_runs.push_back(run);
  endfunction

  // Drop the recentering runs whose release is due
  function void drain_prune();
    for (int index = drain_runs.size() - 1; index >= 0; index--) begin
      if (drain_runs[index].taken >= 0
          && env.vif.cycle > drain_runs[index].taken + drain_runs[index].limit) begin
        drain_runs.delete(index);
      end
    end
  endfunction

  function bit drain_free_book(int unsigned book);
    foreach (drain_runs[index]) if (drain_runs[index].book == book) return 0;
    return 1;
  endfunction

  function bit drain_may_recenter();
    return drain_runs.size() < 2;
  endfunction

  // Cycle at which each planned trigger is taken
  task drain_watch();
    gob_event_t seen;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n && env.vif.s_axis_tvalid && env.vif.s_axis_tready) begin
        seen = env.vif.s_axis_tdata;
        foreach (drain_runs[index]) begin
          if (drain_runs[index].taken < 0 && drain_runs[index].seq == seen.seq) begin
            drain_runs[index].taken = env.vif.cycle;
          end
        end
      end
    end
  endtask

  // First level of an empty side, which places its window
  function void drain_first(int unsigned key);
    int offset;
    offset = 4000 + int'($urandom_range(8000));
    drain_add(key, offset);
    drain_start[key] = drain_placed(key[0], offset);
  endfunction

  // Window level that leaves the best in bucket 2 (bid) or 1 (ask) or below it
  function bit drain_add_window(int unsigned key);
    longint unsigned near_ids[$];
    int              offset;
    drain_split(key, 1, near_ids);
    if (near_ids.size() >= drain_window_cap || !drain_room()) return 0;
    if (key[0] == SIDE_BID) begin
      if (!drain_free(key, drain_start[key], drain_start[key] + 3 * bucket() - 1, offset)) return 0;
    end else begin
      if (!drain_free(key, drain_start[key] + bucket(), drain_start[key] + WIN_TICKS - 1, offset))
        return 0;
    end
    drain_add(key, offset);
    return 1;
  endfunction

  // Far level within three far buckets on the worse side of the window
  function bit drain_add_far(int unsigned key);
    longint unsigned far_ids[$];
    int              offset;
    drain_split(key, 0, far_ids);
    if (far_ids.size() >= drain_far_cap || !drain_room()) return 0;
    if (key[0] == SIDE_BID) begin
      if (!drain_free(key, drain_start[key] - 3 * FAR_BUCKET_TICKS, drain_start[key] - 1, offset))
        return 0;
      if (offset < drain_margin) return 0;
    end else begin
      if (!drain_free(
              key,
              drain_start[key] + WIN_TICKS,
              drain_start[key] + WIN_TICKS + 3 * FAR_BUCKET_TICKS - 1,
              offset
          ))
        return 0;
      if (offset > int'(RANGE_TICKS) - 1 - drain_margin) return 0;
    end
    drain_add(key, offset);
    return 1;
  endfunction

  // Partial CANCEL or EXECUTE of any level
  function bit drain_reduce(int unsigned key);
    longint unsigned id;
    int unsigned     left;
    int unsigned     qty;
    if (drain_orders.count(key) == 0) return 0;
    id   = drain_orders.pick(key);
    left = drain_orders.order[key][id].qty;
    if (left < 2) return 0;
    qty = 1 + $urandom_range(left - 2);
    drain_orders.order[key][id].qty = left - qty;
    drain_push(beat($urandom_range(1) ? EV_CANCEL : EV_EXECUTE, key / 2, 0, id, 0, qty));
    return 1;
  endfunction

  // DELETE of a far level or of a window level behind the best
  function bit drain_delete_other(int unsigned key, bit window_only);
    longint unsigned near_ids[$];
    longint unsigned far_ids [$];
    drain_split(key, 0, far_ids);
    if (!window_only && far_ids.size() > 0 && $urandom_range(1)) begin
      drain_delete(key, far_ids[$urandom_range(far_ids.size()-1)]);
      return 1;
    end
    drain_split(key, 1, near_ids);
    if (near_ids.size() < 2) return 0;
    drain_delete(key, near_ids[$urandom_range(near_ids.size()-2)]);
    return 1;
  endfunction

  // Delete every level of a side, far levels first, so that nothing recenters
  function void drain_wipe(int unsigned key);
    longint unsigned near_ids[$];
    longint unsigned far_ids [$];
    drain_split(key, 0, far_ids);
    drain_split(key, 1, near_ids);
    foreach (far_ids[index]) drain_delete(key, far_ids[index]);
    foreach (near_ids[index]) drain_delete(key, near_ids[index]);
    drain_start.delete(key);
    if (drain_probe.exists(key)) drain_probe.delete(key);
  endfunction

  // Queue far pulls on up to three other books, each of whose sides has more levels than its
  // cache can hold, or a new far level where the store is small
  function void drain_pressure(int unsigned book);
    int unsigned key;
    int          done;
    done = 0;
    for (int tries = 0; tries < 12 && done < 3; tries++) begin
      key = $urandom_range(2 * books - 1);
      if (key / 2 == book || !drain_start.exists(key) || !drain_free_book(key / 2)) continue;
      if (drain_orders.count(key) > 8 && drain_delete_other(key, 1)) done++;
      else if (drain_add_far(key)) done++;
    end
  endfunction

  // Empty a window that has far levels behind it. Half of the drains first swap the side's far
  // levels for new ones, whose pulls then queue behind those of the other books, so that the
  // engine finds the cache short or empty.
  function bit drain_window(int unsigned key);
    longint unsigned near_ids[$];
    longint unsigned far_ids [$];
    bit              fresh;
    int              added;
    drain_split(key, 1, near_ids);
    drain_split(key, 0, far_ids);
    if (near_ids.size() == 0) return 0;
    fresh = (far_ids.size() == 0) || $urandom_range(1);
    drain_pressure(key / 2);
    if (fresh) begin
      foreach (far_ids[index]) drain_delete(key, far_ids[index]);
      added = 0;
      repeat (1 + $urandom_range(drain_far_cap - 1)) added += drain_add_far(key);
      if (added > 0) drain_fresh++;
    end
    foreach (near_ids[index]) drain_delete(key, near_ids[index]);

    // Expect a jump to the best far level when far levels are left
    if (drain_orders.count(key) == 0) begin
      drain_start.delete(key);
    end else begin
      drain_start[key] = drain_placed(key[0], drain_best(key));
      drain_jumps++;
      drain_probe[key] = 1;
      drain_block(key, 1);
    end
    return 1;
  endfunction

  // ADD on the better side of the window, which jumps to it
  function bit drain_jump_better(int unsigned key);
    int offset;
    if (!drain_room()) return 0;
    if (key[0] == SIDE_BID) begin
      offset = drain_start[key] + WIN_TICKS + $urandom_range(2 * FAR_BUCKET_TICKS);
      if (offset > int'(RANGE_TICKS) - 1 - drain_margin) return 0;
    end else begin
      offset = drain_start[key] - 1 - int'($urandom_range(2 * FAR_BUCKET_TICKS));
      if (offset < drain_margin) return 0;
    end
    drain_add(key, offset);
    drain_start[key] = drain_placed(key[0], offset);
    drain_jumps++;
    drain_probe[key] = 1;
    drain_block(key, 1);
    return 1;
  endfunction

  // ADD one bucket past the best toward the better side. The window that placement gives slides
  // once, while one with the best a bucket further in would not.
  function void drain_probe_side(int unsigned key);
    int offset;
    bit made;
    drain_probe.delete(key);
    if (key[0] == SIDE_BID) begin
      made = drain_start[key] + int'(WIN_TICKS) < int'(RANGE_TICKS) && drain_free(
          key, drain_start[key] + 3 * bucket(), drain_start[key] + 4 * bucket() - 1, offset);
    end else begin
      made = drain_start[key] > 0 &&
          drain_free(key, drain_start[key], drain_start[key] + bucket() - 1, offset);
    end
    if (!made) return;
    drain_add(key, offset);
    drain_start[key] += (key[0] == SIDE_BID) ? bucket() : -bucket();
    drain_slides++;
    drain_block(key, 0);
  endfunction

  // One step of the traffic on a side whose book is free
  function void drain_step();
    int unsigned key;
    int          draw;
    bit          done;
    int          bid_low;
    int          ask_high;

    drain_prune();
    key  = 0;
    done = 0;
    for (int tries = 0; tries < 16 && !done; tries++) begin
      key = $urandom_range(2 * books - 1);
      done = drain_free_book(key / 2) &&
          (drain_start.exists(key) || drain_orders.total + 1 < drain_order_cap);
    end
    if (!done) return;

    // Probe a side that has just jumped, once its book has taken the jump
    if (drain_probe.exists(key) && drain_may_recenter()) begin
      drain_probe_side(key);
      return;
    end
    if (!drain_start.exists(key)) begin
      if (drain_orders.total + 1 < drain_order_cap) drain_first(key);
      return;
    end

    // Start again on a side that has come close to an end of the range
    bid_low  = drain_margin + 3 * FAR_BUCKET_TICKS + WIN_TICKS;
    ask_high = int'(RANGE_TICKS) - drain_margin - 3 * FAR_BUCKET_TICKS - 2 * WIN_TICKS;
    if ((key[0] == SIDE_BID && drain_start[key] < bid_low)
        || (key[0] == SIDE_ASK && drain_start[key] > ask_high)) begin
      if ($urandom_range(1) == 0 || !drain_may_recenter() || !drain_jump_better(key)) begin
        drain_wipe(key);
      end
      return;
    end

    // Favour removals near the order cap, so that the sides keep turning over
    draw = $urandom_range(199);
    if (drain_orders.total + 2 > drain_order_cap) draw = 90 + draw / 2;
    if (draw < 50) done = drain_add_window(key);
    else if (draw < 90) done = drain_add_far(key);
    else if (draw < 130) done = drain_reduce(key);
    else if (draw < 165) done = drain_delete_other(key, 0);
    else if (draw < 189) done = drain_may_recenter() && drain_window(key);
    else if (draw < 195) done = drain_may_recenter() && drain_jump_better(key);
    else begin
      drain_wipe(key);
      done = 1;
    end
    if (!done) done = drain_reduce(key);
    if (!done) done = drain_delete_other(key, 0);
  endfunction

  // Wait until no recentering can run, then compare the counts with the planned ones
  task drain_check(string when);
    longint unsigned slides;
    longint unsigned jumps;
    longint unsigned late;
    env.feed.wait_done();
    env.strategy.set_ready(100);
    env.quiesce();
    repeat (RC_TRIGGER_STAGE + 2 * RC_JUMP_LIMIT) @(posedge env.vif.clk);
    env.quiesce();
    read_recenters(slides, jumps);
    read_late(late);
    $display(
        "rc_drain_jump: %s, %0d slides and %0d jumps, planned %0d and %0d, %0d drains with new far levels, %0d views held",
        when, slides, jumps, drain_slides, drain_jumps, drain_fresh, late);
    if (slides != drain_slides || jumps != drain_jumps) begin
      tb_error($sformatf(
               "rc_drain_jump: %s, counted %0d slides and %0d jumps, placement gives %0d and %0d",
               when,
               slides,
               jumps,
               drain_slides,
               drain_jumps
               ));
    end
  endtask

  function void drain_forget();
    drain_orders.reset();
    drain_start.delete();
    drain_probe.delete();
    drain_runs.delete();
    drain_used.delete();
    drain_pushed = 0;
    drain_slides = 0;
    drain_jumps  = 0;
    drain_fresh  = 0;
  endfunction

  task run_drain_jump(int events, int book_count);
    int remaining;
    int half;
    int phase;
    int ready;
    int previous;
    int burst;
    int reported;
    longint sent;
    bit mid_reset;
    int unsigned far_entries;

    books            = book_count;
    first_background = 0;
    noise            = 1;
    previous         = 100;
    mid_reset        = $test$plusargs("mid_reset");
    drain_orders     = new();
    drain_margin     = 1000;
    far_entries      = FAR_BANKS * FAR_ROWS * FAR_WAYS;

    // Keep few levels where the far store is small, so that it refuses no far level
    if (far_entries < 16 * 16) begin
      drain_window_cap = 2;
      drain_far_cap    = 2;
      drain_order_cap  = (ORD_ENTRIES / 2 < 15) ? ORD_ENTRIES / 2 - 1 : 15;
    end else begin
      drain_window_cap = 10;
      drain_far_cap    = 10;
      drain_order_cap  = ORD_ENTRIES / 2;
      if (drain_order_cap > far_entries / 3) drain_order_cap = far_entries / 3;
      if (drain_order_cap > 24 * books) drain_order_cap = 24 * books;
    end
    program_books(books);
    drain_forget();
    fork
      env.exceptions.run_background(64);
      drain_watch();
    join_none
    $display("rc_drain_jump: %0d books, at most %0d orders, %0d window and %0d far levels a side%s",
             books, drain_order_cap, drain_window_cap, drain_far_cap,
             mid_reset ? ", reset under traffic" : "");

    for (int part = 0; part < 2; part++) begin
      half      = events / 2;
      remaining = half;
      reported  = half;
      phase     = 0;
      while (remaining > 0) begin
        // Change the output ready every 1,500 beats, mostly to high so that the latency is checked
        if ((half - remaining) / 1500 != phase) begin
          phase = (half - remaining) / 1500;
          case ($urandom_range(
              5
          ))
            1: ready = 70;
            2: ready = 30;
            3: ready = -1;
            default: ready = 100;
          endcase
          env.feed.push_ready(ready);
          if (ready < 0) env.feed.push_idle($urandom_range(200));
          if (ready == 100 && previous != 100 && env.feed.drain_after_both) env.feed.push_drain();
          previous = ready;
        end
        // Wait a cycle when every side that could take a step has its book recentering
        while (remaining > 0 && env.feed.items.size() < 16) begin
          sent = drain_pushed;
          drain_step();
          if (drain_pushed == sent) break;
          remaining -= drain_pushed - sent;
        end
        @(posedge env.vif.clk);
        if (reported - remaining >= 1000) begin
          reported = remaining;
          $display(
              "rc_drain_jump: part %0d, %0d beats left, %0d orders, %0d slides and %0d jumps planned",
              part, remaining, drain_orders.total, drain_slides, drain_jumps);
        end
      end
      drain_check($sformatf("part %0d", part));
      previous = 100;
      if (part == 1) continue;
      if (!mid_reset) begin
        if (env.feed.drain_after_both) env.feed.push_drain();
        continue;
      end

      // Reset while a burst of the same traffic is still going in
      burst = 40 + $urandom_range(200);
      for (int step = 0; step < burst; step++) begin
        while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
        drain_step();
      end
      repeat ($urandom_range(200)) @(posedge env.vif.clk);
      env.exceptions.stop_background();
      $display("rc_drain_jump: reset under traffic at cycle %0d, %0d beats not yet offered",
               env.vif.cycle, env.feed.items.size());
      env.feed.flush();
      env.reset_block(4);
      env.feed.push_ready(100);
      drain_forget();
      program_books(books);
      env.exceptions.pause = 0;
    end
    env.exceptions.stop_background();

    // Publish every level that is left
    for (int unsigned key = 0; key < 2 * books; key++) begin
      if (drain_start.exists(key)) drain_wipe(key);
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
    end
    env.feed.wait_done();
  endtask

  // Recentering with the release fill. Each kind sets up book 0 (or one book a round), sends the
  // events that recenter it, and checks every update of the recentered side against the window
  // rule: a view whose levels all lie inside the side's window never waits.
  gob_rc_watch_t watched[$];

  // Prices of a side's levels from the shadows, best first
  function void side_prices(int unsigned key, ref int prices[$]);
    int all[$];
    for (int index = 0; index < near_orders.count(key); index++) begin
      all.push_back(near_orders.order[key][near_orders.ids[key][index]].price);
    end
    for (int index = 0; index < far_orders.count(key); index++) begin
      all.push_back(far_orders.order[key][far_orders.ids[key][index]].price);
    end
    if (key[0] == SIDE_BID) all.rsort();
    else all.sort();
    prices.delete();
    foreach (all[index]) begin
      if (prices.size() == 0 || prices[prices.size()-1] != all[index]) prices.push_back(all[index]);
    end
  endfunction

  // Every level of the side's view lies inside the window that starts at the given offset
  function bit view_inside(int unsigned book, bit side, int start);
    int prices [$];
    int shown;
    int offset;
    side_prices(book * 2 + side, prices);
    shown = (prices.size() < env.topn_levels) ? prices.size() : env.topn_levels;
    for (int index = 0; index < shown; index++) begin
      offset = prices[index] - int'(base_of(book));
      if (offset < start || offset >= start + int'(WIN_TICKS)) return 0;
    end
    return 1;
  endfunction

  // Order of a side ranked by price, 0 for the best, or the worst with a negative rank
  function longint unsigned ranked_order(int unsigned key, int rank);
    int              prices [$];
    int              wanted;
    longint unsigned id;
    side_prices(key, prices);
    wanted = (rank >= 0) ? prices[rank] : prices[prices.size()+rank];
    for (int index = 0; index < near_orders.count(key); index++) begin
      id = near_orders.ids[key][index];
      if (near_orders.order[key][id].price == wanted) return id;
    end
    for (int index = 0; index < far_orders.count(key); index++) begin
      id = far_orders.ids[key][index];
      if (far_orders.order[key][id].price == wanted) return id;
    end
    tb_error($sformatf("rc_fill: no order at price %0d", wanted));
    return 0;
  endfunction

  function int unsigned side_levels(int unsigned key);
    return near_orders.count(key) + far_orders.count(key);
  endfunction

  // DELETE of one order, watched against the window that starts at the given offset
  function void watched_delete(int unsigned book, bit side, longint unsigned id, int start,
                               bit parked);
    gob_rc_watch_t entry;
    gob_event_t    made;
    int unsigned   key;
    key = book * 2 + side;
    if (near_orders.live(key, id)) near_orders.remove(key, id);
    else far_orders.remove(key, id);
    made            = beat(EV_DELETE, book, 0, id, 0, 0);
    entry.book      = book;
    entry.side      = side;
    entry.seq       = made.seq;
    entry.parked    = parked;
    entry.in_window = view_inside(book, side, start);
    entry.quiet     = 0;
    watched.push_back(entry);
    env.feed.push_beat(made);
  endfunction

  // Start a new run of a side, once its output has drained
  function void watch_quiet(int unsigned book, bit side);
    gob_rc_watch_t entry;
    entry.book  = book;
    entry.side  = side;
    entry.quiet = 1;
    watched.push_back(entry);
  endfunction

  // Delete every order of a side worst first, which never moves the best and so never recenters
  task wipe_side(int unsigned book, bit side);
    longint unsigned id;
    int unsigned     key;
    key = book * 2 + side;
    while (side_levels(
        key
    ) > 0) begin
      id = ranked_order(key, -1);
      if (near_orders.live(key, id)) near_orders.remove(key, id);
      else far_orders.remove(key, id);
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      env.feed.push_beat(beat(EV_DELETE, book, 0, id, 0, 0));
    end
  endtask

  // Wait until the slides and jumps counted reach the given totals
  task wait_recentered(longint unsigned slides_goal, longint unsigned jumps_goal, int limit);
    longint unsigned slides;
    longint unsigned jumps;
    longint          began;
    began = env.vif.cycle;
    forever begin
      repeat (16) @(posedge env.vif.clk);
      read_recenters(slides, jumps);
      if (slides >= slides_goal && jumps >= jumps_goal) break;
      if (env.vif.cycle - began > 8 * limit) begin
        tb_error($sformatf("rc_fill: no release %0d cycles after the trigger", 8 * limit));
        break;
      end
    end
  endtask

  // Check the watched updates. A view inside the window leaves at its fixed latency, unless an
  // earlier view of its run may have waited, and a parked one has an update of its own. The
  // replayed updates must follow each other closely, because a held view waits for a far pull.
  task check_watched(string label, longint released_at);
    bit            may_wait     [int unsigned];
    int unsigned   key;
    longint        beat_at;
    longint        sent;
    longint        previous;
    longint        first_replay;
    longint        widest;
    int            strict;
    int            replayed;
    string         problem;
    string         how;
    gob_rc_watch_t entry;
    strict   = 0;
    replayed = 0;
    previous = -1;
    widest   = 0;
    foreach (watched[index]) begin
      entry = watched[index];
      key   = entry.book * 2 + entry.side;
      if (entry.quiet) begin
        may_wait[key] = 0;
        continue;
      end
      if (!may_wait.exists(key)) may_wait[key] = 0;
      if (!entry.in_window) begin
        may_wait[key] = 1;
        continue;
      end
      if (may_wait[key]) continue;
      beat_at = taken_cycle(entry.seq);
      sent = (update_cycle.exists(entry.book) && update_cycle[entry.book].exists(entry.seq)) ?
          update_cycle[entry.book][entry.seq] : -1;
      if (beat_at < 0) begin
        tb_error($sformatf("%s: beat of seq %0d not seen at the input", label, entry.seq));
        continue;
      end
      if (sent < 0) begin
        problem = "no update of its own";
        foreach (updates_seen[later]) begin
          if (updates_seen[later].book == entry.book && updates_seen[later].side == entry.side
              && updates_seen[later].cycle > beat_at) begin
            problem = $sformatf(
                "no update of its own, and the side's next update carries seq %0d, %0d cycles after the release",
                updates_seen[later].seq,
                updates_seen[later].cycle - released_at
            );
            break;
          end
        end
      end else if (!entry.parked && sent != beat_at + RC_FIXED_LATENCY) begin
        problem = $sformatf(
            "its update %0d cycles after the beat, fixed latency %0d",
            sent - beat_at,
            RC_FIXED_LATENCY
        );
      end else begin
        problem = "";
      end
      if (problem != "") begin
        how = entry.parked ? "parked" : "new";
        tb_error($sformatf(
                 "%s: book %0d side %0d seq %0d (%s), every level of its view inside the window, has %s",
                 label,
                 entry.book,
                 entry.side,
                 entry.seq,
                 how,
                 problem
                 ));
        continue;
      end
      if (!entry.parked) begin
        strict++;
        continue;
      end
      if (replayed == 0) first_replay = sent;
      else if (sent - previous > widest) widest = sent - previous;
      previous = sent;
      replayed++;
    end
    $display("%s: %0d views inside the window checked at latency %0d", label, strict,
             RC_FIXED_LATENCY);
    if (replayed > 0) begin
      $display(
          "%s: %0d parked views replayed, first update %0d cycles after the release, at most %0d cycles apart",
          label, replayed, first_replay - released_at, widest);
      if (widest > RC_REPLAY_GAP) begin
        tb_error($sformatf(
                 "%s: replayed updates %0d cycles apart, at most %0d", label, widest, RC_REPLAY_GAP
                 ));
      end
    end
    watched.delete();
  endtask

  // Counts, duration and park-queue stalls of one recentering kind
  task check_recentering(string label, longint unsigned slides_goal, longint unsigned jumps_goal,
                         longint unsigned stalls_before, int unsigned trigger_seq,
                         output longint released_at);
    longint unsigned slides;
    longint unsigned jumps;
    longint unsigned longest;
    longint unsigned stalls;
    int unsigned     limit;
    bit              jump;
    string           name;
    jump  = (jumps_goal > 0);
    limit = jump ? RC_JUMP_LIMIT : RC_SLIDE_LIMIT;
    name  = jump ? RC_JUMP_MAX : RC_SLIDE_MAX;
    read_recenters(slides, jumps);
    read_figure(name, longest);
    env.csr.read_counter("STALL_PARK_FULL", stalls);
    released_at = taken_cycle(trigger_seq) + RC_TRIGGER_STAGE + longest;
    $display("%s: %0d slides and %0d jumps, longest %0d cycles (limit %0d)", label, slides, jumps,
             longest, limit);
    $display("%s: %0d cycles stalled on a full park queue, longest input stall %0d cycles", label,
             stalls - stalls_before, stall_longest);
    if (slides != slides_goal || jumps != jumps_goal) begin
      tb_error($sformatf("%s: expected %0d slides and %0d jumps", label, slides_goal, jumps_goal));
    end
    if (longest == 0 || longest > limit) begin
      tb_error($sformatf("%s: took %0d cycles, limit %0d", label, longest, limit));
    end
    if (stalls != stalls_before) tb_error($sformatf("%s: the park queue filled", label));
    if (stall_longest > RC_STALL_LONGEST) begin
      tb_error(
          $sformatf(
          "%s: input stalled for %0d cycles, at most %0d", label, stall_longest, RC_STALL_LONGEST));
    end
  endtask

  task run_fill(string kind);
    books            = (NUM_BOOKS < 24) ? NUM_BOOKS : 24;
    first_background = 2;
    program_books(books);
    fork
      env.exceptions.run_background(64);
      watch_ports();
    join_none
    $display("rc_fill: %s", kind);
    case (kind)
      "jump_short":       fill_jump_short();
      "jump_wide":        fill_jump_wide();
      "slide_replay":     fill_slide_replay(SIDE_BID);
      "slide_replay_ask": fill_slide_replay(SIDE_ASK);
      "pull_slide":       fill_pull_rounds(0);
      "pull_clear":       fill_pull_rounds(1);
      default:            tb_finish_fail({"unknown fill kind ", kind});
    endcase
    env.feed.wait_done();
    env.exceptions.stop_background();
  endtask

  // Ask window of three levels, two levels in the next far bucket and 30 beyond the window that
  // a jump to them places. Three EXECUTEs empty the window while events of the book keep coming
  // behind them at a rate that cannot fill its park queue within the jump limit.
  task fill_jump_short();
    longint unsigned window_ids    [$];
    longint unsigned id;
    longint unsigned front;
    longint unsigned stalls_before;
    longint          released_at;
    gob_event_t      made;
    int unsigned     book;
    int unsigned     key;
    int unsigned     trigger_seq;
    int              border;
    int              start;
    int              spacing;
    int              parked;
    book = 0;
    key = book * 2 + SIDE_ASK;
    border = ask_window() + WIN_TICKS;
    set_up_background(4, 6);

    // Add three window levels in bucket 1, then the far levels
    for (int level = 0; level < 3; level++) begin
      push_add(near_orders, book, SIDE_ASK, base_of(book) + ask_window() + bucket() + 1 + 2 * level,
               10, id);
      window_ids.push_back(id);
    end
    push_add(far_orders, book, SIDE_ASK, base_of(book) + border + 4, 1000, front);
    push_add(far_orders, book, SIDE_ASK, base_of(book) + border + 12, 50, id);
    start = drain_placed(SIDE_ASK, border + 4);
    for (int level = 0; level < 30; level++) begin
      push_add(far_orders, book, SIDE_ASK, base_of(book) + start + WIN_TICKS + 1 + 2 * level,
               5 + level, id);
    end
    env.feed.wait_done();
    env.quiesce();
    check_no_recentering();
    env.csr.read_counter("STALL_PARK_FULL", stalls_before);

    // Empty the window, then keep the book busy with other books' events in between
    watching      = 1;
    stall_longest = 0;
    foreach (window_ids[index]) begin
      near_orders.remove(key, window_ids[index]);
      made = beat(EV_EXECUTE, book, 0, window_ids[index], 0, 10);
      trigger_seq = made.seq;
      env.feed.push_beat(made);
    end
    parked  = PARK_DEPTH / 2;
    spacing = RC_JUMP_LIMIT / parked;
    for (int step = 0; step < parked; step++) begin
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      far_orders.order[key][front].qty--;
      env.feed.push_beat(beat(EV_CANCEL, book, 0, front, 0, 1));
      for (int other = 1; other < spacing; other++) env.feed.push_beat(make_background());
    end
    wait_recentered(0, 1, RC_JUMP_LIMIT);
    env.feed.wait_done();
    env.quiesce();
    check_recentering("rc_fill jump_short", 0, 1, stalls_before, trigger_seq, released_at);

    // Add six levels inside the new window behind the moved two, then delete from the best
    for (int level = 0; level < 6; level++) begin
      push_add(near_orders, book, SIDE_ASK, base_of(book) + border + bucket() + 1 + level, 9, id);
    end
    env.feed.wait_done();
    env.quiesce();
    watch_quiet(book, SIDE_ASK);
    repeat (4) watched_delete(book, SIDE_ASK, ranked_order(key, 0), start, 0);
    env.feed.wait_done();
    env.quiesce();
    check_watched("rc_fill jump_short", released_at);
    wipe_side(book, SIDE_ASK);
    watching = 0;
  endtask

  // Bid window of its anchor alone, and 12 far levels below it that all lie inside the window
  // that a jump to the best of them places, with six more beyond it
  task fill_jump_wide();
    longint unsigned anchor;
    longint unsigned id;
    longint unsigned stalls_before;
    longint          released_at;
    gob_event_t      made;
    int unsigned     book;
    int unsigned     key;
    int unsigned     trigger_seq;
    int              spacing;
    int              start;
    book    = 0;
    key     = book * 2 + SIDE_BID;
    spacing = (bucket() >= 64) ? 7 : 2;
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, anchor);
    for (int level = 0; level < 12; level++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + bid_window() - 10 - spacing * level,
               20 + level, id);
    end
    start = drain_placed(SIDE_BID, bid_window() - 10);
    for (int level = 0; level < 6; level++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + start - 5 - 3 * level, 5, id);
    end
    env.feed.wait_done();
    env.quiesce();
    check_no_recentering();
    env.csr.read_counter("STALL_PARK_FULL", stalls_before);

    // Empty the window, then delete the best four behind the claim, so that they are parked
    watching      = 1;
    stall_longest = 0;
    near_orders.remove(key, anchor);
    made        = beat(EV_DELETE, book, 0, anchor, 0, 0);
    trigger_seq = made.seq;
    env.feed.push_beat(made);
    env.feed.push_idle(RC_TRIGGER_STAGE + 4);
    watch_quiet(book, SIDE_BID);
    repeat (4) watched_delete(book, SIDE_BID, ranked_order(key, 0), start, 1);
    wait_recentered(0, 1, RC_JUMP_LIMIT);
    env.feed.wait_done();
    env.quiesce();
    check_recentering("rc_fill jump_wide", 0, 1, stalls_before, trigger_seq, released_at);

    // Delete the best back to back while the view stays inside the window, then the levels
    // beyond it, then the rest from the best
    watch_quiet(book, SIDE_BID);
    while (view_inside(
        book, SIDE_BID, start
    ) && near_orders.count(
        key
    ) + far_orders.count(
        key
    ) > 6 + 5) begin
      watched_delete(book, SIDE_BID, ranked_order(key, 0), start, 0);
    end
    env.feed.wait_done();
    env.quiesce();
    repeat (6) begin
      id = ranked_order(key, -1);
      far_orders.remove(key, id);
      env.feed.push_beat(beat(EV_DELETE, book, 0, id, 0, 0));
    end
    env.feed.wait_done();
    env.quiesce();
    watch_quiet(book, SIDE_BID);
    while (side_levels(key) > 0) watched_delete(book, SIDE_BID, ranked_order(key, 0), start, 0);
    env.feed.wait_done();
    env.quiesce();
    check_watched("rc_fill jump_wide", released_at);
    watching = 0;
  endtask

  // Bid window of an anchor in bucket 2 and two levels in bucket 0, with the whole bucket below
  // it far and more far levels beyond. Deletes right before the trigger shrink the cache and post
  // a pull, and deleting the anchor slides the window down, so that the levels behind the short
  // cache move into it. The deletes behind the claim are replayed at the release. The ask side
  // mirrors this with its best rising into bucket 3.
  task fill_slide_replay(bit side);
    longint unsigned anchor;
    longint unsigned inner;
    longint unsigned second;
    longint unsigned id;
    longint unsigned stalls_before;
    longint          released_at;
    gob_event_t      made;
    int unsigned     book;
    int unsigned     key;
    int unsigned     trigger_seq;
    int              start;
    int              price;
    string           label;
    book  = 0;
    key   = book * 2 + side;
    label = (side == SIDE_BID) ? "rc_fill slide_replay" : "rc_fill slide_replay_ask";

    // Mirror the ask side, whose best rises into bucket 3 and slides the window up
    if (side == SIDE_BID) begin
      start = bid_window() - bucket();
      push_add(near_orders, book, side, base_of(book) + bid_anchor(), 10, anchor);
      push_add(near_orders, book, side, base_of(book) + bid_window() + bucket() - 2, 30, inner);
      push_add(near_orders, book, side, base_of(book) + bid_window() + bucket() - 5, 31, second);
    end else begin
      start = ask_window() + bucket();
      push_add(near_orders, book, side, base_of(book) + ask_anchor(), 10, anchor);
      push_add(near_orders, book, side, base_of(book) + ask_window() + 3 * bucket() + 1, 30, inner);
      push_add(near_orders, book, side, base_of(book) + ask_window() + 3 * bucket() + 4, 31,
               second);
    end
    for (int tick = 1; tick <= bucket(); tick++) begin
      price = (side == SIDE_BID) ? bid_window() - tick : ask_window() + WIN_TICKS - 1 + tick;
      push_add(far_orders, book, side, base_of(book) + price, tick, id);
    end
    for (int level = 0; level < 10; level++) begin
      price = (side == SIDE_BID) ? start - 1 - 3 * level : start + WIN_TICKS + 3 * level;
      push_add(far_orders, book, side, base_of(book) + price, 2, id);
    end
    env.feed.wait_done();
    env.quiesce();
    check_no_recentering();
    env.csr.read_counter("STALL_PARK_FULL", stalls_before);

    // Shrink the cache, then slide, then delete behind the level that stays best
    watching      = 1;
    stall_longest = 0;
    near_orders.remove(key, second);
    env.feed.push_beat(beat(EV_DELETE, book, 0, second, 0, 0));
    repeat (3) begin
      id = ranked_order(key, 2);
      far_orders.remove(key, id);
      env.feed.push_beat(beat(EV_DELETE, book, 0, id, 0, 0));
    end
    near_orders.remove(key, anchor);
    made        = beat(EV_DELETE, book, 0, anchor, 0, 0);
    trigger_seq = made.seq;
    env.feed.push_beat(made);
    env.feed.push_idle(RC_TRIGGER_STAGE + 4);
    watch_quiet(book, side);
    repeat (8) watched_delete(book, side, ranked_order(key, 1), start, 1);
    wait_recentered(1, 0, RC_SLIDE_LIMIT);
    env.feed.wait_done();
    env.quiesce();
    check_recentering(label, 1, 0, stalls_before, trigger_seq, released_at);

    // Delete behind the best back to back while the view stays inside the window
    watch_quiet(book, side);
    while (view_inside(
        book, side, start
    ) && side_levels(
        key
    ) > 10 + 5) begin
      watched_delete(book, side, ranked_order(key, 1), start, 0);
    end
    env.feed.wait_done();
    env.quiesce();

    // Delete the levels beyond the window worst first, then the rest behind the best, then the best
    repeat (10) begin
      id = ranked_order(key, -1);
      far_orders.remove(key, id);
      env.feed.push_beat(beat(EV_DELETE, book, 0, id, 0, 0));
    end
    env.feed.wait_done();
    env.quiesce();
    watch_quiet(book, side);
    while (side_levels(key) > 1) watched_delete(book, side, ranked_order(key, 1), start, 0);
    watched_delete(book, side, ranked_order(key, 0), start, 0);
    env.feed.wait_done();
    env.quiesce();
    check_watched(label, released_at);
    watching = 0;
  endtask

  // One round on a bid side of eight window levels, two far levels in the bucket below the
  // window and six beyond it. Four deletes shrink the cache to its window levels, which posts the
  // pull of the two far levels, and after the delay the book is parked for a slide (then a parked
  // DELETE of a pulled level) or for a CLEAR and a rebuild. Without a park the round only
  // measures when the pull merges. Gives the cycles from the last shrinking delete to the claim
  // and to the first update after it.
  task pull_round(bit clear, bit park, int unsigned book, int delay, output longint claim_gap,
                  output longint merge_gap);
    longint unsigned window_ids    [$];
    longint unsigned id;
    longint unsigned first_far;
    longint unsigned slides_before;
    longint unsigned jumps_before;
    longint unsigned slides;
    longint unsigned jumps;
    longint          shrink_at;
    gob_event_t      made;
    int unsigned     key;
    int unsigned     trigger_seq;
    int unsigned     shrink_seq;
    int              low;
    key = book * 2 + SIDE_BID;
    low = bid_window();
    read_recenters(slides_before, jumps_before);

    // Add the window levels best first, then the far levels
    push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 10, id);
    window_ids.push_back(id);
    for (int level = 0; level < 6; level++) begin
      push_add(near_orders, book, SIDE_BID, base_of(book) + low + 2 * bucket() - 1 - level,
               11 + level, id);
      window_ids.push_back(id);
    end
    push_add(near_orders, book, SIDE_BID, base_of(book) + low + 1, 30, id);
    push_add(far_orders, book, SIDE_BID, base_of(book) + low - 3, 40, first_far);
    push_add(far_orders, book, SIDE_BID, base_of(book) + low - 9, 41, id);
    for (int level = 0; level < 6; level++) begin
      push_add(far_orders, book, SIDE_BID, base_of(book) + low - bucket() - 5 - 7 * level, 3, id);
    end
    env.feed.wait_done();
    env.quiesce();

    // Shrink the cache to its four window levels, which posts the pull
    watching = 1;
    for (int index = 6; index >= 3; index--) begin
      near_orders.remove(key, window_ids[index]);
      made       = beat(EV_DELETE, book, 0, window_ids[index], 0, 0);
      shrink_seq = made.seq;
      env.feed.push_beat(made);
    end
    if (delay > 0) env.feed.push_idle(delay);

    // Slide down by leaving the best in bucket 0, or clear the book and build it again
    trigger_seq = shrink_seq;
    if (park && !clear) begin
      for (int index = 0; index < 3; index++) begin
        near_orders.remove(key, window_ids[index]);
        made        = beat(EV_DELETE, book, 0, window_ids[index], 0, 0);
        trigger_seq = made.seq;
        env.feed.push_beat(made);
      end
      env.feed.push_idle(RC_TRIGGER_STAGE + 4);
      far_orders.remove(key, first_far);
      env.feed.push_beat(beat(EV_DELETE, book, 0, first_far, 0, 0));
    end else if (park) begin
      made        = beat(EV_CLEAR, book, 0, 0, 0, 0);
      trigger_seq = made.seq;
      env.feed.push_beat(made);
      near_orders.clear(key);
      far_orders.clear(key);
      push_add(near_orders, book, SIDE_BID, base_of(book) + bid_anchor(), 12, id);
      push_add(near_orders, book, SIDE_BID, base_of(book) + low + bucket() + 1, 13, id);
      push_add(far_orders, book, SIDE_BID, base_of(book) + low - 9, 77, id);
      for (int level = 0; level < 3; level++) begin
        push_add(far_orders, book, SIDE_BID, base_of(book) + low - bucket() - 5 - 7 * level,
                 4 + level, id);
      end
      env.feed.push_beat(beat(EV_LIVE, book, 0, 0, 0, 0));
    end
    env.feed.wait_done();
    env.quiesce();
    if (park && clear) env.check_book_state(book);

    // Find the side's first update after the last shrinking delete's own update was due
    shrink_at = taken_cycle(shrink_seq);
    claim_gap = taken_cycle(trigger_seq) + RC_TRIGGER_STAGE - shrink_at;
    merge_gap = -1;
    foreach (updates_seen[index]) begin
      if (updates_seen[index].book == book && updates_seen[index].side == SIDE_BID
          && updates_seen[index].cycle >= shrink_at + RC_FIXED_LATENCY) begin
        merge_gap = updates_seen[index].cycle - shrink_at;
        break;
      end
    end

    // Delete every level worst first, which never recenters
    wipe_side(book, SIDE_BID);
    env.feed.wait_done();
    env.quiesce();
    watching = 0;
    read_recenters(slides, jumps);
    if (slides - slides_before != (park && !clear) || jumps != jumps_before) begin
      tb_error($sformatf(
               "rc_fill: round on book %0d counted %0d slides and %0d jumps",
               book,
               slides - slides_before,
               jumps - jumps_before
               ));
    end
  endtask

  // A first round measures when the pull merges. The others park the book right behind the
  // shrinking deletes and then every RC_PULL_STEP cycles over the last RC_PULL_SPAN cycles
  // before that merge, so that the claims fall while the pull scans and once its buffer has
  // filled. The ports cannot show when the buffer fills.
  task fill_pull_rounds(bit clear);
    longint claim_gap;
    longint merge_gap;
    longint merge_at;
    int     rounds;
    int     delay;
    int     pending;
    string  label;
    label = clear ? "rc_fill pull_clear" : "rc_fill pull_slide";
    pull_round(clear, 0, 0, 0, claim_gap, merge_at);
    $display("%s: the pull merged %0d cycles after the last shrinking delete", label, merge_at);
    if (merge_at < RC_FIXED_LATENCY) tb_error({label, ": the pull's first update not seen"});
    rounds  = RC_PULL_SPAN / RC_PULL_STEP + 2;
    pending = 0;
    for (int round = 0; round < rounds; round++) begin
      delay = (round == 0) ? 0 : merge_at - RC_PULL_SPAN + RC_PULL_STEP * (round - 1)
          - RC_TRIGGER_STAGE - 4;
      if (delay < 0) delay = 0;
      pull_round(clear, 1, (round + 1) % books, delay, claim_gap, merge_gap);
      if (merge_gap > claim_gap) pending++;
      $display(
          "%s: round %0d parked the book %0d cycles after the pull was posted, first update %0d cycles after the claim",
          label, round, claim_gap, merge_gap - claim_gap);
    end
    $display("%s: %0d of %0d rounds parked the book while its pull was pending", label, pending,
             rounds);
    if (pending == 0) tb_error({label, ": no round parked the book while its pull was pending"});
  endtask

endclass
