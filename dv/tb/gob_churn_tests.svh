// Directory writes under traffic

class gob_churn_tests extends gob_tests;

  // Books with a locate from the start, books first mapped during the test, and the locates
  // that the writes choose from
  int unsigned all_books;
  int unsigned spare;
  int unsigned pool                     [$];

  // Locates that the generator leaves alone while their entry is written, unmapped books whose
  // every event has been counted, and books to clear once they have a locate again
  bit          blocked[int unsigned];
  bit          settled[int unsigned];
  bit          clear_soon[int unsigned];

  // s_axis_tready of the last cycles, to tell whether a write met its CLEAR waiting
  localparam int READY_HISTORY = 4096;
  bit          ready_at                 [READY_HISTORY];

  // Register process state, and the locate of a CLEAR whose entry is written once it is taken
  bit          stopping;
  bit          registers_idle;
  bit          registers_done;
  bit          burst_pending;
  int unsigned burst_locate;
  int unsigned burst_books              [            $];

  // CLEARs of each book in the last epoch window, which stay below the epoch limit
  longint      clear_times[int unsigned]                [$];

  // Traffic shape
  int unsigned write_gap;
  int unsigned burst_permille;
  int unsigned untracked_percent;
  int unsigned clear_percent;
  int unsigned read_percent;
  longint      settle_timeout;
  longint      epoch_window;
  int unsigned epoch_cap;

  // Writes and beats sent, by kind
  int          unmaps;
  int          maps_first;
  int          maps_back;
  int          moves;
  int          takeovers;
  int          refusals;
  int          refusals_beyond;
  int          rewrites;
  int          read_backs;
  int          clear_writes;
  int          clear_unmaps;
  int          waiting_writes;
  int          in_flight_writes;
  int          building_writes;
  int          bursts;
  int          burst_clears;
  int          untracked_clears;
  int          parked_unmaps;
  int          base_reads;
  int          settles;
  int          untracked_beats;
  longint      longest_settle;
  longint      longest_write;

  function new(gob_env env);
    super.new(env);
    spare             = 6;
    write_gap         = 150;
    burst_permille    = 5;
    untracked_percent = 2;
    clear_percent     = 75;
    read_percent      = 15;
    settle_timeout    = 200000;
    epoch_window      = 6 * ORD_ENTRIES / 8;
    epoch_cap         = 13;
  endfunction

  function void read_options();
    void'($value$plusargs("spare=%d", spare));
    void'($value$plusargs("write_gap=%d", write_gap));
    void'($value$plusargs("burst=%d", burst_permille));
    void'($value$plusargs("epoch_window=%d", epoch_window));
    void'($value$plusargs("read_percent=%d", read_percent));
    if (read_percent > 100) read_percent = 100;
    if (!$value$plusargs("rebuild=%d", rebuild_permille)) rebuild_permille = 8;
    if (write_gap < 8) write_gap = 8;
  endfunction

  // Locates from 3000 up, or above the books' own locates in a small directory
  function int unsigned extra_locate(int unsigned index);
    if (DIR_LOCATES >= 3000 + 64) return 3000 + index;
    return DIR_LOCATES / 2 + NUM_BOOKS + index;
  endfunction

  function bit mapped(int unsigned book);
    return env.model.book_locate.exists(book);
  endfunction

  function int unsigned locate_now(int unsigned book);
    return env.model.book_locate[book];
  endfunction

  function bit usable(int unsigned book);
    return mapped(book) && !blocked.exists(locate_now(book));
  endfunction

  function void usable_books(ref int unsigned candidates[$]);
    for (int unsigned index = 0; index < all_books; index++) begin
      if (usable(index)) candidates.push_back(index);
    end
  endfunction

  // Send a beat made for a book through the locate that the book has now
  function gob_event_t aim(gob_event_t result, int unsigned book);
    if (result.locate == locate_of(book)) result.locate = locate_now(book);
    return result;
  endfunction

  // Beats of a locate still queued or on the port
  function bit locate_in_feed(int unsigned locate);
    if (env.feed.offering && env.feed.current.locate == locate) return 1;
    foreach (env.feed.items[index]) begin
      if (env.feed.items[index].kind == ITEM_BEAT && env.feed.items[index].beat.locate == locate)
        return 1;
    end
    return 0;
  endfunction

  // A book with a usable locate, the last one in 30% of the picks
  function bit pick_book(output int unsigned book);
    int unsigned candidates[$];
    if (last_book < all_books && usable(last_book) && $urandom_range(99) < 30) begin
      book = last_book;
      return 1;
    end
    usable_books(candidates);
    if (candidates.size() == 0) return 0;
    book      = candidates[$urandom_range(candidates.size()-1)];
    last_book = book;
    return 1;
  endfunction

  function int unsigned usable_with_orders(int unsigned book);
    for (int unsigned step = 0; step < all_books; step++) begin
      if (usable((book + step) % all_books) && shadow.count((book + step) % all_books) > 0)
        return (book + step) % all_books;
    end
    return book;
  endfunction

  function bit pick_unmapped_locate(output int unsigned locate);
    int unsigned candidates[$];
    foreach (pool[index]) begin
      if (!env.model.directory.exists(pool[index]) && !blocked.exists(pool[index]))
        candidates.push_back(pool[index]);
    end
    if (candidates.size() == 0) return 0;
    locate = candidates[$urandom_range(candidates.size()-1)];
    return 1;
  endfunction

  // A CLEAR is sent to a book only while it has had fewer than epoch_cap in the epoch window, so
  // that no CLEAR reaches the epoch limit and waits for the sweeper. A window of 0 sends them all.
  function bit clear_allowed(int unsigned book);
    if (epoch_window == 0) return 1;
    if (!clear_times.exists(book)) return 1;
    while (clear_times[book].size() > 0 && clear_times[book][0] + epoch_window < env.vif.cycle)
    void'(clear_times[book].pop_front());
    return clear_times[book].size() < epoch_cap;
  endfunction

  function void note_clear(int unsigned book);
    clear_times[book].push_back(env.vif.cycle);
  endfunction

  function gob_event_t start_rebuild(int unsigned book);
    note_clear(book);
    shadow.clear(book);
    snapshot_left[book] = 4 + $urandom_range(40);
    rebuilds++;
    if (clear_soon.exists(book)) clear_soon.delete(book);
    return aim(beat(EV_CLEAR, book, 0, 0, 0, 0), book);
  endfunction

  // Mix of the random test on a mapped book, with the table load held under the cap, stranded
  // orders included
  function gob_event_t make_churn();
    int unsigned book;
    int unsigned locate;
    int          draw;
    gob_event_t  result;

    // Beats of an unmapped locate are untracked
    if ($urandom_range(99) < untracked_percent && pick_unmapped_locate(locate)) begin
      result =
          beat(EV_ADD, 0, $urandom_range(1), new_id(), price_for(0, 0), 1 + $urandom_range(99));
      result.locate = locate;
      untracked_beats++;
      return result;
    end
    if (!pick_book(book)) begin
      result = beat(EV_ADD, 0, 0, new_id(), price_for(0, 0), 5);
      result.locate = untracked_locate();
      return result;
    end

    // A moved book is cleared soon, so its stranded orders leave the table
    if (clear_soon.exists(book) && clear_allowed(book)) return start_rebuild(book);
    if ((snapshot_left.exists(book) || clear_allowed(book)) && make_rebuild(book, result)) begin
      if (result.etype == EV_CLEAR) note_clear(book);
      return aim(result, book);
    end

    draw = $urandom_range(99);
    if (draw < 38 && env.model.live_orders >= load_cap) begin
      if (shadow.count(book) == 0) book = usable_with_orders(book);
      result = (shadow.count(book) > 0) ? make_delete(book) : make_error(book);
    end else if (draw < 38) result = make_add(book);
    else if (draw < 50) result = make_reduce(EV_CANCEL, book, 50);
    else if (draw < 60) result = make_reduce(EV_EXECUTE, book, 50);
    else if (draw < 75) result = make_delete(book);
    else if (draw < 94) result = make_replace(book);
    else result = make_error(book);

    // A CLEAR among the faults starts a rebuild as well, so the generator forgets the orders
    if (result.etype == EV_CLEAR && result.locate == locate_of(book)) begin
      if (clear_allowed(book)) return start_rebuild(book);
      result.etype = EV_LIVE;
    end

    // Rare sequence gap and level overflow
    if ($urandom_range(99) == 0) begin
      seq        = seq + 1 + $urandom_range(9);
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
    return aim(result, book);
  endfunction

  // CLEARs of five to seven books on consecutive beats, so that the last ones find every park
  // queue bound. The entry of the last one, or of an untracked CLEAR after them, is written once
  // it is taken, while it waits.
  function int push_burst();
    int unsigned candidates[$];
    int unsigned pick;
    int unsigned locate;
    int          count;
    gob_event_t  result;
    count = 5 + $urandom_range(2);
    for (int unsigned index = 0; index < all_books; index++) begin
      if (usable(index) && clear_allowed(index)) candidates.push_back(index);
    end
    if (candidates.size() < count) return 0;
    burst_books.delete();
    while (burst_books.size() < count) begin
      pick = $urandom_range(candidates.size() - 1);
      burst_books.push_back(candidates[pick]);
      candidates.delete(pick);
    end
    foreach (burst_books[index]) env.feed.push_beat(start_rebuild(burst_books[index]));
    locate = locate_now(burst_books[count-1]);
    if ($urandom_range(3) == 0 && pick_unmapped_locate(locate)) begin
      result        = beat(EV_CLEAR, 0, 0, 0, 0, 0);
      result.locate = locate;
      env.feed.push_beat(result);
      untracked_clears++;
      count++;
    end
    bursts++;
    burst_clears += count;
    if (registers_idle && !burst_pending) begin
      burst_locate          = locate;
      blocked[burst_locate] = 1;
      burst_pending         = 1;
    end
    return count;
  endfunction

  // Keep the feed a few beats ahead
  task top_up_churn(ref int remaining, input int depth);
    while (remaining > 0 && env.feed.items.size() < depth) begin
      if ($urandom_range(999) < burst_permille) remaining -= push_burst();
      env.feed.push_beat(make_churn());
      remaining--;
    end
  endtask

  // Stop the generator on a locate and wait until none of its beats is left in the feed
  task block(int unsigned locate);
    blocked[locate] = 1;
    while (locate_in_feed(locate)) @(posedge env.vif.clk);
  endtask

  // One DIR_ENTRY write, checked against the one-locate rule and applied to the model at its
  // response
  task write_entry(int unsigned locate, int unsigned book, bit valid, bit selected,
                   output bit refused);
    longint took;
    env.write_directory(locate, book, valid, refused, selected);
    took = env.csr.write_answered - env.csr.write_taken;
    if (took > longest_write) longest_write = took;
    if (took > 40) begin
      $display(
          "dir_churn: cycle %0d, DIR_ENTRY write of locate %0d answered %0d cycles after its handshake",
          env.vif.cycle, locate, took);
    end
  endtask

  // Wait until the block has counted every event of a book that the model has taken. For a
  // book with no locate nothing more can come, so it is then quiet.
  task settle(int unsigned book);
    int unsigned applied;
    int unsigned rejected;
    longint      began;
    began = env.vif.cycle;
    forever begin
      env.csr.write(reg_addr("BOOK_SEL"), book);
      env.csr.read(reg_addr("BOOK_APPLIED"), applied);
      env.csr.read(reg_addr("BOOK_REJECTED"), rejected);
      if (applied == env.model.applied_of(book) && rejected == env.model.rejected_of(book)) break;
      if (applied > env.model.applied_of(book) || rejected > env.model.rejected_of(book)) begin
        tb_error($sformatf(
                 "book %0d: BOOK_APPLIED %0d and BOOK_REJECTED %0d pass the model's %0d and %0d",
                 book,
                 applied,
                 rejected,
                 env.model.applied_of(
                     book
                 ),
                 env.model.rejected_of(
                     book
                 )
                 ));
        break;
      end
      if (env.vif.cycle - began > settle_timeout) begin
        tb_error($sformatf(
                 "book %0d: BOOK_APPLIED %0d and BOOK_REJECTED %0d after %0d cycles, model %0d and %0d",
                 book,
                 applied,
                 rejected,
                 settle_timeout,
                 env.model.applied_of(
                     book
                 ),
                 env.model.rejected_of(
                     book
                 )
                 ));
        break;
      end
      repeat (64) @(posedge env.vif.clk);
    end
    check_state(book);
    if (!mapped(book)) settled[book] = 1;
    settles++;
    if (env.vif.cycle - began > longest_settle) longest_settle = env.vif.cycle - began;
  endtask

  // State, epoch and rebuild flag of a settled book, which no event can change until it is
  // mapped again, against the model
  task check_state(int unsigned book);
    int unsigned value;
    int unsigned state;
    int unsigned epoch;
    bit          flag;
    env.csr.write(reg_addr("BOOK_SEL"), book);
    env.csr.read(reg_addr("BOOK_STATE"), value);
    state = (value & reg_addr("BOOK_STATE_STATE_MASK")) >> reg_addr("BOOK_STATE_STATE_SHIFT");
    epoch = (value & reg_addr("BOOK_STATE_EPOCH_MASK")) >> reg_addr("BOOK_STATE_EPOCH_SHIFT");
    flag  = (value & reg_addr("BOOK_STATE_REBUILD_STALE_MASK")) != 0;
    if (state != env.model.state_of(
            book
        ) || epoch != env.model.epoch_of(
            book
        ) || flag != (env.model.state_of(
            book
        ) == ST_BUILDING && env.model.stale_flag.exists(
            book
        ) && env.model.stale_flag[book])) begin
      tb_error($sformatf(
               "book %0d settled at cycle %0d reads state %0d epoch %0d flag %0d, model state %0d epoch %0d",
               book,
               env.vif.cycle,
               state,
               epoch,
               flag,
               env.model.state_of(
                   book
               ),
               env.model.epoch_of(
                   book
               )
               ));
    end
  endtask

  // Forget the orders of a book that a write moved to a new locate, and clear it soon in most
  // cases
  function void strand(int unsigned book);
    shadow.clear(book);
    if ($urandom_range(99) < clear_percent) clear_soon[book] = 1;
  endfunction

  function void count_map(bit moved, bit back, bit owned);
    if (moved) moves++;
    else if (back) maps_back++;
    else maps_first++;
    if (owned) takeovers++;
  endfunction

  // Count a write of a locate whose book took a beat in the last 16 cycles or is rebuilding, so
  // that events of the locate are in flight or may be parked
  function void note_meeting(int unsigned book);
    if (env.feed.book_beat.exists(book) && env.csr.write_taken - env.feed.book_beat[book] <= 16)
      in_flight_writes++;
    if (env.model.state_of(book) == ST_BUILDING) building_writes++;
  endfunction

  // Unmap the locate of a random book
  task unmap_one();
    int unsigned candidates[$];
    int unsigned book;
    int unsigned locate;
    bit          refused;
    usable_books(candidates);
    if (candidates.size() <= all_books / 3) return;
    book   = candidates[$urandom_range(candidates.size()-1)];
    locate = locate_now(book);
    block(locate);
    write_entry(locate, 0, 0, 0, refused);
    note_meeting(book);
    if (settled.exists(book)) settled.delete(book);
    blocked.delete(locate);
    unmaps++;
    $display("dir_churn: cycle %0d, locate %0d unmapped from book %0d", env.vif.cycle, locate,
             book);
  endtask

  // Map an unmapped book to its last locate, to an unmapped locate or to the locate of another
  // book. A write that moves the book waits until the book is quiet.
  task map_one();
    int unsigned candidates[$];
    int unsigned taken     [$];
    int unsigned book;
    int unsigned locate;
    int unsigned owner;
    bit          owned;
    bit          moved;
    bit          back;
    bit          refused;
    int          draw;
    for (int unsigned index = 0; index < all_books; index++) begin
      if (!mapped(index)) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    book = candidates[$urandom_range(candidates.size()-1)];

    // Choose the locate
    foreach (pool[index]) begin
      if (env.model.directory.exists(pool[index]) && !blocked.exists(pool[index]))
        taken.push_back(pool[index]);
    end
    draw = $urandom_range(99);
    if (draw < 40 && env.model.last_locate.exists(
            book
        ) && !blocked.exists(
            env.model.last_locate[book]
        )) begin
      locate = env.model.last_locate[book];
    end else if (draw >= 75 && taken.size() > 0) begin
      locate = taken[$urandom_range(taken.size()-1)];
    end else if (!pick_unmapped_locate(locate)) begin
      return;
    end
    moved = env.model.last_locate.exists(book) && env.model.last_locate[book] != locate;
    back  = env.model.last_locate.exists(book) && env.model.last_locate[book] == locate;
    if (moved && !settled.exists(book)) settle(book);
    owned = env.model.directory.exists(locate);
    owner = owned ? env.model.directory[locate] : 0;

    block(locate);
    write_entry(locate, book, 1, 0, refused);
    if (owned) note_meeting(owner);
    if (!refused && moved) strand(book);
    if (!refused && owned && settled.exists(owner)) settled.delete(owner);
    blocked.delete(locate);
    if (refused) return;
    count_map(moved, back, owned);
    $display("dir_churn: cycle %0d, locate %0d mapped to book %0d%s%s", env.vif.cycle, locate,
             book, moved ? ", a move that marks it" : "", owned ? $sformatf
             (", taken from book %0d", owner) : "");
  endtask

  // A second locate for a mapped book, or a book beyond the build, while events of the locate
  // flow, which must answer SLVERR and change nothing
  task refuse_one();
    int unsigned       candidates[$];
    int unsigned       book;
    int unsigned       locate;
    bit                refused;
    logic        [1:0] response;
    usable_books(candidates);
    if (candidates.size() == 0) return;
    book = candidates[$urandom_range(candidates.size()-1)];
    do locate = pool[$urandom_range(pool.size()-1)]; while (locate == locate_now(book));

    // A book beyond the build answers SLVERR as well, which the model does not judge
    if (NUM_BOOKS < 512 && $urandom_range(3) == 0) begin
      env.csr.write(reg_addr("DIR_SEL"), locate);
      env.csr.write_response(reg_addr("DIR_ENTRY"), reg_addr("DIR_ENTRY_VALID_MASK"
                             ) | (NUM_BOOKS + $urandom_range(511 - NUM_BOOKS)), response);
      if (response != 2'b10) begin
        tb_error($sformatf(
                 "directory write of locate %0d to a book beyond the build answered %0d",
                 locate,
                 response
                 ));
      end
      refusals_beyond++;
      return;
    end
    write_entry(locate, book, 1, 0, refused);
    refusals++;
  endtask

  // Write the entry of a mapped locate again, while its events flow
  task rewrite_one();
    int unsigned candidates[$];
    int unsigned book;
    bit          refused;
    usable_books(candidates);
    if (candidates.size() == 0) return;
    book = candidates[$urandom_range(candidates.size()-1)];
    write_entry(locate_now(book), book, 1, 0, refused);
    rewrites++;
  endtask

  // Read an entry back, with the book field free when it is invalid
  task read_entry(int unsigned locate, bit selected);
    int unsigned value;
    int unsigned book;
    bit          valid;
    if (!selected) env.csr.write(reg_addr("DIR_SEL"), locate);
    env.csr.read(reg_addr("DIR_ENTRY"), value);
    valid = (value & reg_addr("DIR_ENTRY_VALID_MASK")) != 0;
    book  = (value & reg_addr("DIR_ENTRY_BOOK_MASK")) >> reg_addr("DIR_ENTRY_BOOK_SHIFT");
    if (valid != env.model.directory.exists(
            locate
        ) || (valid && book != env.model.directory[locate])) begin
      tb_error($sformatf(
               "DIR_ENTRY of locate %0d reads 0x%08h, model %s",
               locate,
               value,
               env.model.directory.exists(
                   locate
               ) ? $sformatf(
                   "book %0d", env.model.directory[locate]
               ) : "invalid"
               ));
    end
    read_backs++;
  endtask

  // Read an entry and the base of a book beside the traffic
  task read_back_one();
    int unsigned book;
    int unsigned value;
    read_entry(pool[$urandom_range(pool.size()-1)], 0);
    book = $urandom_range(all_books - 1);
    env.csr.write(reg_addr("BOOK_SEL"), book);
    env.csr.read(reg_addr("BOOK_BASE"), value);
    if (value != env.model.base_of(book)) begin
      tb_error($sformatf(
               "BOOK_BASE of book %0d reads %0d, model %0d", book, value, env.model.base_of(book)));
    end
    base_reads++;
  endtask

  // Settle an unmapped book, so that a later write may move it at once
  task settle_one();
    int unsigned candidates[$];
    for (int unsigned index = 0; index < all_books; index++) begin
      if (!mapped(index) && !settled.exists(index)) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    settle(candidates[$urandom_range(candidates.size()-1)]);
  endtask

  // Write the entry of a burst's last CLEAR as soon as it is taken: unmap it, or map it to an
  // unmapped book that needs no wait. Then read it back, and now and then unmap the locate of
  // another book of the burst, whose events are parked behind its CLEAR.
  task write_for_clear();
    int unsigned locate;
    int unsigned cleared;
    int unsigned candidates[$];
    int unsigned book;
    int unsigned other;
    bit          tracked;
    bit          selected;
    bit          moved;
    bit          back;
    bit          refused;
    longint      took;
    longint      taken_at;
    string       outcome;
    locate = burst_locate;
    env.csr.write(reg_addr("DIR_SEL"), locate);
    while (locate_in_feed(locate)) @(posedge env.vif.clk);
    tracked  = env.model.directory.exists(locate);
    cleared  = tracked ? env.model.directory[locate] : 0;
    taken_at = tracked ? env.feed.book_beat[cleared] : env.feed.last_accept_any;

    // Give the waiting CLEAR's book a second locate first, now and then, which must be refused
    selected = 1;
    if (tracked && $urandom_range(2) == 0) begin
      do other = pool[$urandom_range(pool.size()-1)]; while (other == locate);
      write_entry(other, cleared, 1, 0, refused);
      refusals++;
      selected = 0;
    end
    for (int unsigned index = 0; index < all_books; index++) begin
      if (mapped(index)) continue;
      if (settled.exists(
              index
          ) || !env.model.last_locate.exists(
              index
          ) || env.model.last_locate[index] == locate) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0 || (tracked && $urandom_range(1) == 0)) begin
      write_entry(locate, 0, 0, selected, refused);
      clear_unmaps++;
      outcome = "unmapped";
    end else begin
      book  = candidates[$urandom_range(candidates.size()-1)];
      moved = env.model.last_locate.exists(book) && env.model.last_locate[book] != locate;
      back  = env.model.last_locate.exists(book) && env.model.last_locate[book] == locate;
      write_entry(locate, book, 1, selected, refused);
      if (!refused && moved) strand(book);
      if (!refused) count_map(moved, back, tracked);
      outcome = $sformatf("mapped to book %0d", book);
    end
    if (tracked) note_meeting(cleared);
    took = env.csr.write_answered - env.csr.write_taken;
    if (held_low(taken_at, env.csr.write_taken)) waiting_writes++;
    if (tracked && settled.exists(cleared)) settled.delete(cleared);
    clear_writes++;
    blocked.delete(locate);
    burst_pending = 0;
    $display(
        "dir_churn: cycle %0d, locate %0d of a waiting %s %s, answered %0d cycles after its handshake",
        env.vif.cycle, locate, tracked ? $sformatf("CLEAR of book %0d", cleared)
        : "untracked CLEAR", outcome, took);
    read_entry(locate, 1);

    // Another book of the burst
    if ($urandom_range(1) == 0) return;
    other = burst_books[$urandom_range(burst_books.size()-1)];
    if (!usable(other)) return;
    locate = locate_now(other);
    block(locate);
    write_entry(locate, 0, 0, 0, refused);
    note_meeting(other);
    if (settled.exists(other)) settled.delete(other);
    blocked.delete(locate);
    parked_unmaps++;
    $display("dir_churn: cycle %0d, locate %0d unmapped from book %0d behind its CLEAR",
             env.vif.cycle, locate, other);
  endtask

  task watch_ready();
    forever begin
      @(posedge env.vif.clk);
      ready_at[env.vif.cycle%READY_HISTORY] = env.vif.s_axis_tready;
    end
  endtask

  // s_axis_tready low in every cycle after one cycle up to another
  function bit held_low(longint after, longint last);
    if (last - after >= READY_HISTORY || last <= after) return 0;
    for (longint cycle = after + 1; cycle <= last; cycle++) begin
      if (ready_at[cycle%READY_HISTORY]) return 0;
    end
    return 1;
  endfunction

  // Register writes and reads at random times beside the traffic
  task run_registers();
    int draw;
    int pause;
    while (1) begin
      registers_idle = 1;
      pause          = write_gap / 4 + $urandom_range(write_gap * 3 / 2);
      repeat (pause) begin
        if (stopping || burst_pending) break;
        @(posedge env.vif.clk);
      end
      registers_idle = 0;
      if (burst_pending) begin
        write_for_clear();
        continue;
      end
      if (stopping) break;
      // Read back in read_percent of the turns, and share the rest among the writes
      draw = $urandom_range(99);
      if (draw < int'(read_percent)) read_back_one();
      else begin
        draw = $urandom_range(84);
        if (draw < 22) unmap_one();
        else if (draw < 52) map_one();
        else if (draw < 64) refuse_one();
        else if (draw < 70) rewrite_one();
        else settle_one();
      end
    end
    registers_done = 1;
  endtask

  task run_dir_churn(int events, int book_count);
    int              remaining;
    int              phase;
    int              ready;
    int              previous;
    int              report;
    longint unsigned waited;
    longint unsigned dropped;

    noise = 1;
    read_options();
    if (book_count + spare > NUM_BOOKS) begin
      spare      = NUM_BOOKS / 4;
      book_count = NUM_BOOKS - spare;
    end
    books     = book_count;
    all_books = books + spare;

    // A CLEAR beyond the epoch limit holds its book's LIVE until the sweeper's pass boundary
    env.feed.drain_limit += 100000;
    program_books(books);
    for (int unsigned book = books; book < all_books; book++) begin
      env.csr.set_base(book, base_of(book));
      env.model.set_base(book, base_of(book));
    end
    for (int unsigned book = 0; book < all_books; book++) pool.push_back(locate_of(book));
    for (int unsigned index = 0; index < 16; index++) pool.push_back(extra_locate(index));
    env.latency.enforce       = 1;
    env.feed.drain_after_both = 1;
    $display(
        "dir_churn: %0d events, %0d books mapped and %0d spare, %0d locates, a register access every %0d cycles on average, at most %0d CLEARs of a book in %0d cycles",
        events, books, spare, pool.size(), write_gap, epoch_cap, epoch_window);
    fork
      env.exceptions.run_background(4);
      run_registers();
      watch_ready();
    join_none

    remaining = events;
    phase     = -1;
    previous  = 100;
    report    = events - 2000;
    while (remaining > 0) begin
      // Change the output ready every 1,500 beats, ready or nearly so most of the time
      if ((events - remaining) / 1500 != phase) begin
        phase = (events - remaining) / 1500;
        case ($urandom_range(
            9
        ))
          0, 1, 2: ready = 100;
          3: ready = -1;
          4: ready = 50;
          default: ready = 80 + $urandom_range(19);
        endcase

        // Start with the output ready, so that the direct path is checked from the reset on
        if (phase == 0) ready = 100;
        env.feed.push_ready(ready);
        if (ready < 0) env.feed.push_idle($urandom_range(300));
        if (ready == 100 && previous != 100) env.feed.push_drain();
        previous = ready;
      end
      top_up_churn(remaining, 4);
      @(posedge env.vif.clk);
      if (remaining <= report) begin
        env.csr.read_counter("EXCQ_DROP", dropped);
        $display(
            "dir_churn: cycle %0d, %0d beats left, %0d updates, %0d orders live, %0d writes, %0d exceptions dropped",
            env.vif.cycle, remaining, env.strategy.received, env.model.live_orders,
            unmaps + maps_first + maps_back + moves + clear_writes, dropped);
        report -= 2000;
      end
    end

    // Let the last register access end, then settle every book and read its state
    stopping = 1;
    while (!registers_done) @(posedge env.vif.clk);
    env.feed.push_ready(100);
    env.feed.wait_done();
    env.exceptions.stop_background();
    for (int unsigned book = 0; book < all_books; book++) settle(book);
    for (int unsigned book = 0; book < all_books; book++) env.check_book_state(book);
    env.csr.read_counter("STALL_CLEAR_WAIT", waited);

    $display(
        "dir_churn: %0d unmaps, %0d first maps, %0d maps back, %0d moves, %0d taken from another book",
        unmaps, maps_first, maps_back, moves, takeovers);
    $display(
        "dir_churn: %0d refused for a second locate, %0d for a book beyond the build, %0d rewrites, %0d entries and %0d bases read back",
        refusals, refusals_beyond, rewrites, read_backs, base_reads);
    $display(
        "dir_churn: %0d bursts of %0d CLEARs, %0d entries of a burst's last CLEAR written (%0d unmapped, %0d untracked CLEARs sent), %0d while it waited, %0d more locates of a burst unmapped",
        bursts, burst_clears, clear_writes, clear_unmaps, untracked_clears, waiting_writes,
        parked_unmaps);
    $display(
        "dir_churn: %0d writes of a locate with a beat taken in the 16 cycles before, %0d of a rebuilding book",
        in_flight_writes, building_writes);
    $display(
        "dir_churn: %0d rebuilds, %0d untracked beats, %0d settles (longest %0d cycles), longest write %0d cycles, STALL_CLEAR_WAIT %0d",
        rebuilds, untracked_beats, settles, longest_settle, longest_write, waited);
  endtask

endclass
