// RAM reads beside replays and recentering

class gob_read_tests extends gob_probe_tests;

  // A read is granted at most this many cycles after its first refusal, and the refusals begin
  // no earlier than the RAM request of a read on a quiet input
  localparam int unsigned GRANT_LIMIT = 18;
  localparam int unsigned SNAPSHOT_ADDS = 450;

  int unsigned     quiet[string];
  int unsigned     longest[string];
  int unsigned     count[string];
  int unsigned     beyond[string];
  int unsigned     limit_of[string];
  string           phase;
  int unsigned     replay_book;
  int unsigned     recenter_book;
  int unsigned     other_books;
  longint unsigned high_id;

  function new(gob_env env);
    super.new(env);
  endfunction

  // Weigh one access against its time on a quiet input plus the grant limit
  function void judge(string name, longint first, longint last);
    string       key;
    int unsigned taken;
    int unsigned limit;
    taken = last - first;
    if (phase == "quiet") begin
      if (!quiet.exists(name) || taken > quiet[name]) quiet[name] = taken;
      return;
    end
    key   = {name, " during ", phase};
    limit = quiet[name] + GRANT_LIMIT;
    if (!count.exists(key)) begin
      count[key]   = 0;
      longest[key] = 0;
      beyond[key]  = 0;
    end
    count[key]++;
    limit_of[key] = limit;
    if (taken > longest[key]) longest[key] = taken;
    if (taken <= limit) return;
    beyond[key]++;
    if (beyond[key] <= 4) begin
      $display("read_bound: %s took %0d cycles at cycle %0d, limit %0d, s_axis_tready low in %0d",
               name, taken, last, limit, taken_by(ready_low, last) - taken_by(ready_low, first));
    end
  endfunction

  function int unsigned entry_of(int unsigned book);
    return reg_addr("DIR_ENTRY_VALID_MASK") |
        ((book << reg_addr("DIR_ENTRY_BOOK_SHIFT")) & reg_addr("DIR_ENTRY_BOOK_MASK"));
  endfunction

  // Read the entry and the base of one book, and write its own entry again, which changes nothing
  task access_round(int unsigned book, bit rewrite);
    int unsigned       value;
    longint            first;
    longint            last;
    logic        [1:0] response;

    env.csr.write(reg_addr("DIR_SEL"), locate_of(book));
    timed_read(reg_addr("DIR_ENTRY"), value, first, last);
    if (value != entry_of(book)) begin
      tb_error($sformatf("read_bound: DIR_ENTRY of book %0d reads 0x%08h", book, value));
    end
    judge("DIR_ENTRY read", first, last);

    env.csr.write(reg_addr("BOOK_SEL"), book);
    timed_read(reg_addr("BOOK_BASE"), value, first, last);
    if (value != base_of(book)) begin
      tb_error($sformatf("read_bound: BOOK_BASE of book %0d reads %0d", book, value));
    end
    judge("BOOK_BASE read", first, last);

    if (!rewrite) return;
    env.csr.write(reg_addr("DIR_SEL"), locate_of(book));
    env.csr.write_response(reg_addr("DIR_ENTRY"), entry_of(book), response);
    if (response != 2'b00) begin
      tb_error($sformatf(
               "read_bound: own entry of book %0d written again answered %0d", book, response));
    end
    judge("DIR_ENTRY write", env.csr.write_taken, env.csr.write_answered);
  endtask

  // Valid events of the busy books, without REPLACE, whose extra cycle the limit leaves out
  function gob_event_t make_other();
    int unsigned book;
    int          draw;
    book = 1 + $urandom_range(other_books - 1);
    draw = $urandom_range(99);
    if (shadow.count(book) < 20 || (draw < 40 && shadow.count(book) < 200)) return make_add(book);
    if (draw < 60) return make_reduce(EV_CANCEL, book, 0);
    if (draw < 75) return make_reduce(EV_EXECUTE, book, 0);
    return make_delete(book);
  endfunction

  task feed_others(int beats);
    repeat (beats) begin
      while (env.feed.items.size() >= 16) @(posedge env.vif.clk);
      env.feed.push_beat(make_other());
    end
  endtask

  // CLEAR the replay book and send its snapshot back to back, so that it parks and then replays
  // every other cycle while the other books take the free input cycles
  task replay_round(int others);
    bit parked_replace = $test$plusargs("parked_replace");
    bit as_replace;
    shadow.clear(replay_book);
    env.feed.push_beat(beat(EV_CLEAR, replay_book, 0, 0, 0, 0));
    // Make a third of them REPLACEs of earlier snapshot orders if asked
    repeat (SNAPSHOT_ADDS) begin
      as_replace = parked_replace && shadow.count(replay_book) > 0 && $urandom_range(2) == 0;
      env.feed.push_beat(as_replace ? make_replace(replay_book) : make_add(replay_book));
    end
    env.feed.push_beat(beat(EV_LIVE, replay_book, 0, 0, 0, 0));
    feed_others(others);
  endtask

  // Place a ladder of bids at the bottom of the range
  task place_ladder();
    for (int offset = 1; offset <= 200; offset++) begin
      env.feed.push_beat(
          beat(EV_ADD, recenter_book, SIDE_BID, new_id(), base_of(recenter_book) + offset, 10));
    end
    feed_others(400);
  endtask

  // An ADD far above the bid window jumps it and evicts the ladder, and its DELETE jumps the window
  // back and pulls the ladder again
  task jump_round(int others);
    high_id = new_id();
    env.feed.push_beat(beat(
                       EV_ADD, recenter_book, SIDE_BID, high_id, base_of(recenter_book) + 700, 10));
    feed_others(others);
    env.feed.push_beat(beat(EV_DELETE, recenter_book, 0, high_id, 0, 0));
    feed_others(others);
  endtask

  task report();
    int unsigned     total;
    int unsigned     worst;
    int unsigned     jump_max;
    string           worst_key;
    longint unsigned replays;
    longint unsigned engines;
    longint unsigned jumps;
    total = 0;
    worst = 0;

    // Show that the accesses met replay and engine slots
    env.csr.read_counter("STALL_REPLAY", replays);
    env.csr.read_counter("STALL_ENGINE", engines);
    env.csr.read_counter("JUMP_DONE", jumps);
    env.csr.read(reg_addr("RC_JUMP_MAX"), jump_max);
    $display("read_bound: %0d replay and %0d engine stall cycles, %0d jumps, longest %0d cycles",
             replays, engines, jumps, jump_max & reg_addr("RC_MAX_CYCLES_MASK"));

    foreach (quiet[name]) begin
      $display("read_bound: %s takes %0d cycles on a quiet input, limit %0d under load", name,
               quiet[name], quiet[name] + GRANT_LIMIT);
    end
    foreach (count[key]) begin
      $display("read_bound: %s: %0d accesses, longest %0d cycles, %0d beyond the limit", key,
               count[key], longest[key], beyond[key]);
      total += beyond[key];
      if (beyond[key] != 0 && longest[key] > worst) begin
        worst     = longest[key];
        worst_key = key;
      end
    end
    if (total != 0) begin
      tb_error($sformatf(
               "read_bound: %0d register accesses took longer than the grant limit allows, the longest %s %0d cycles against %0d",
               total,
               worst_key,
               worst,
               limit_of[worst_key]
               ));
    end
  endtask

  task run_read_bound();
    bit running;
    int turn;
    int rounds;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    replay_book   = 0;
    other_books   = 5;
    recenter_book = other_books + 1;
    books         = other_books + 2;
    noise         = 1;
    program_books(books);

    // Time each access with no input traffic
    phase = "quiet";
    for (int book = 0; book < books; book++) begin
      access_round(book, 1);
      repeat (20) @(posedge env.vif.clk);
    end

    env.feed.push_ready(100);
    watching = 1;
    fork
      watch();
    join_none

    running = 1;
    turn    = 0;
    fork
      begin
        phase = "replays";
        for (int round = 0; round < rounds; round++) begin
          $display("read_bound: replay round %0d, %0d updates, %0d accesses", round,
                   env.strategy.received, accesses);
          replay_round(3000);
        end
        env.feed.wait_done();
        if (env.far_levels) begin
          phase = "ladder";
          place_ladder();
          env.feed.wait_done();
          phase = "recentering";
          for (int round = 0; round < 3 * rounds; round++) begin
            $display("read_bound: jump round %0d, %0d updates, %0d accesses", round,
                     env.strategy.received, accesses);
            jump_round(1300);
          end
          env.feed.wait_done();
        end
        running = 0;
      end
      begin
        while (running) begin
          access_round(turn % books, turn % 2);
          turn++;
        end
      end
    join
    env.quiesce();
    report();
  endtask

endclass
