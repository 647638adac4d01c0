// Directed case-file runner

class gob_case_runner;

  gob_env          env;
  int unsigned     next_seq;
  longint unsigned next_timestamp;
  longint          updates_at_start;
  int              line_number;
  string           file_name;
  gob_clear_watch  watch;

  function new(gob_env env);
    this.env       = env;
    watch          = new(env);
    next_seq       = 1;
    next_timestamp = 64'h0000_1000_0000_0000;
  endfunction

  // Split a line at blanks, dropping a comment
  function void split(string line, ref string words[$]);
    string word;
    byte   character;
    words.delete();
    word = "";
    for (int index = 0; index < line.len(); index++) begin
      character = line[index];
      if (character == 8'd35) break;
      // Blank, tab, line feed or carriage return
      if (character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Decimal, or hex after 0x, with an optional minus sign
  function longint number(string text);
    longint value;
    bit     negative;
    int     start;
    int     digit;
    byte    character;
    value    = 0;
    negative = 0;
    start    = 0;
    if (text.len() > 0 && text[0] == "-") begin
      negative = 1;
      start    = 1;
    end
    if (text.len() == start) fail($sformatf("bad number '%s'", text));
    if (text.len() > start + 1 && text[start] == "0" && (text[start+1] == "x" || text[start+1] == "X"))
    begin
      if (text.len() == start + 2) fail($sformatf("bad number '%s'", text));
      for (int index = start + 2; index < text.len(); index++) begin
        character = text[index];
        if (character >= "0" && character <= "9") digit = character - "0";
        else if (character >= "a" && character <= "f") digit = character - "a" + 10;
        else if (character >= "A" && character <= "F") digit = character - "A" + 10;
        else begin
          fail($sformatf("bad number '%s'", text));
          digit = 0;
        end
        value = (value << 4) | digit;
      end
    end else begin
      for (int index = start; index < text.len(); index++) begin
        character = text[index];
        if (character < "0" || character > "9") fail($sformatf("bad number '%s'", text));
        value = value * 10 + (character - "0");
      end
    end
    return negative ? -value : value;
  endfunction

  // Number that must fit its field
  function longint field(string text, longint low, longint high, string what);
    longint value;
    value = number(text);
    if (value < low || value > high) begin
      fail($sformatf("%s %s lies outside %0d to %0d", what, text, low, high));
    end
    return value;
  endfunction

  function longint locate_of(string text);
    return field(text, 0, (64'd1 << LOCATE_W) - 1, "locate");
  endfunction

  function longint book_of(string text);
    return field(text, 0, NUM_BOOKS - 1, "book");
  endfunction

  function longint order_of(string text);
    if (text.len() > 0 && text[0] == "-") fail($sformatf("order ID %s is negative", text));
    return number(text);
  endfunction

  function longint price_of(string text);
    return field(text, -(64'sd1 <<< 31), (64'sd1 <<< 32) - 1, "price");
  endfunction

  function longint qty_of(string text);
    return field(text, 0, (64'sd1 <<< QTY_W) - 1, "quantity");
  endfunction

  function longint count_of(string text);
    return field(text, 0, (64'sd1 <<< 32) - 1, "count");
  endfunction

  function void fail(string message);
    tb_finish_fail($sformatf("%s line %0d: %s", file_name, line_number, message));
  endfunction

  function bit side_of(string text);
    if (text == "b") return SIDE_BID;
    if (text == "a") return SIDE_ASK;
    fail($sformatf("side must be b or a, not '%s'", text));
    return SIDE_BID;
  endfunction

  function void need(string words[$], int count);
    if (words.size() != count) fail($sformatf("'%s' takes %0d arguments", words[0], count - 1));
  endfunction

  function int unsigned watched_book(string text);
    longint locate;
    locate = locate_of(text);
    if (!env.model.directory.exists(locate)) fail($sformatf("locate %s is not mapped", text));
    return env.model.directory[locate];
  endfunction

  // Queue one beat with the next sequence number
  function void send(int etype, longint locate, bit side, longint order_id, longint price,
                     longint qty);
    gob_event_t beat;
    beat           = '0;
    beat.etype     = etype[3:0];
    beat.side      = side;
    beat.locate    = locate[LOCATE_W-1:0];
    beat.order_id  = order_id;
    beat.price     = price[PRICE_W-1:0];
    beat.qty       = qty[QTY_W-1:0];
    beat.seq       = next_seq;
    beat.timestamp = next_timestamp;
    next_seq++;
    next_timestamp++;
    env.feed.push_beat(beat);
  endfunction

  // Wait before a count: drain, and publish all unless the output is held
  task settle();
    env.feed.wait_done();
    if (env.strategy.mode == READY_HOLD) repeat (STAGES + 30) @(posedge env.vif.clk);
    else env.quiesce();
  endtask

  task expect_value(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
    $display("line %0d: %s %0d as expected", line_number, what, seen);
  endtask

  // Bounded count, for values that depend on timing or hashing
  task expect_bound(string what, longint seen, string relation, longint limit);
    if (relation == "at_least" && seen < limit) begin
      fail($sformatf("%s is %0d, expected at least %0d", what, seen, limit));
    end
    if (relation == "at_most" && seen > limit) begin
      fail($sformatf("%s is %0d, expected at most %0d", what, seen, limit));
    end
    $display("line %0d: %s %0d, %s %0d as expected", line_number, what, seen,
             (relation == "at_least") ? "at least" : "at most", limit);
  endtask

  // Write a directory entry once the beats before it are taken, with them still in flight. The
  // model takes the write after those beats, because it starts after their handshakes.
  task directory_now(int unsigned locate, int unsigned book, bit valid);
    gob_dir_outcome_e outcome;
    bit               refused;
    env.feed.wait_done();
    outcome = env.model.directory_outcome(locate, book, valid);
    env.csr.set_directory(locate, book, valid, refused);
    if (refused != (outcome == DIR_REFUSED)) begin
      fail($sformatf(
           "directory write of locate %0d %s, expected %s",
           locate,
           refused ? "refused" : "taken",
           (outcome == DIR_REFUSED) ? "SLVERR" : "OKAY"
           ));
    end
    if (!refused) begin
      void'(env.model.set_directory(locate, book, valid));
      env.log_register(REG_DIRECTORY, locate, book, valid);
    end
    $display("line %0d: locate %0d %s, last beat taken at cycle %0d, entry written %0d to %0d",
             line_number, locate, valid ? $sformatf("mapped to book %0d", book) : "unmapped",
             env.feed.last_accept_any, env.csr.write_taken, env.csr.write_answered);
  endtask

  // Reject bytes that no case file holds, so a binary or mangled file cannot pass as comments
  function void check_text(string line);
    byte character;
    for (int index = 0; index < line.len(); index++) begin
      character = line[index];
      if ((character < 8'd32 && character != 8'd9 && character != 8'd10 && character != 8'd13)
          || character > 8'd126) begin
        fail($sformatf("unreadable character 0x%02h in column %0d", character, index + 1));
      end
    end
  endfunction

  function string resolve(string path);
    int    handle;
    string root;
    handle = $fopen(path, "r");
    if (handle != 0) begin
      $fclose(handle);
      return path;
    end
    root = gob_getenv("GOB_ROOT");
    if (root.len() == 0) root = gob_getenv("root");
    return {root, "/", path};
  endfunction

  task run(string path);
    int              handle;
    string           line;
    string           words         [$];
    string           relation;
    int unsigned     queued;
    int unsigned     used;
    int              commands;
    longint unsigned value;
    int              poll_interval;
    longint          watch_limit;

    file_name = path;
    handle    = $fopen(resolve(path), "r");
    if (handle == 0) tb_finish_fail({"cannot open case file ", path});
    updates_at_start = env.strategy.received;
    line_number      = 0;
    commands         = 0;
    $display("case %s", path);

    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      line_number++;
      check_text(line);
      split(line, words);
      if (words.size() == 0) continue;
      commands++;

      // Keep the book selection to the watch while it polls
      if (watch.active() > 0 && words[0] inside {"expect_book", "expect_book_counters", "base",
                                                  "stale", "reset"}) begin
        fail($sformatf("'%s' meets a CLEAR watch that is still polling", words[0]));
      end

      case (words[0])
        "dir": begin
          need(words, 3);
          env.set_directory(locate_of(words[1]), book_of(words[2]), 1);
        end
        "dir_refused": begin
          need(words, 3);
          if (env.model.directory_outcome(
                  locate_of(words[1]), book_of(words[2]), 1
              ) != DIR_REFUSED) begin
            fail("the model takes this directory write, which the case expects to be refused");
          end
          env.set_directory(locate_of(words[1]), book_of(words[2]), 1);
        end
        "drain_exceptions": begin
          need(words, 1);
          settle();
          env.exceptions.drain();
        end
        "flush_exceptions": begin
          need(words, 2);
          env.flush_exceptions(field(words[1], 0, 32'h7FFF_FFFF, "flush delay"));
        end
        "expect_book": begin
          need(words, 2);
          settle();
          env.check_book_state(book_of(words[1]));
        end
        "expect_book_counters": begin
          need(words, 2);
          settle();
          env.check_book_counts(book_of(words[1]));
          $display("line %0d: counters of book %s as expected", line_number, words[1]);
        end
        "undir": begin
          need(words, 2);
          env.set_directory(locate_of(words[1]), 0, 0);
        end
        "dir_now": begin
          need(words, 3);
          directory_now(locate_of(words[1]), book_of(words[2]), 1);
        end
        "undir_now": begin
          need(words, 2);
          directory_now(locate_of(words[1]), 0, 0);
        end
        "expect_write_within": begin
          need(words, 2);
          expect_bound("cycles from the last register write's handshake to its response",
                       env.csr.write_answered - env.csr.write_taken, "at_most", count_of(words[1]));
        end
        "base": begin
          need(words, 3);
          env.set_base(book_of(words[1]), price_of(words[2]));
        end
        "add": begin
          need(words, 6);
          send(EV_ADD, locate_of(words[1]), side_of(words[2]), order_of(words[3]), price_of(words[4]
               ), qty_of(words[5]));
        end
        "cancel": begin
          need(words, 4);
          send(EV_CANCEL, locate_of(words[1]), 0, order_of(words[2]), 0, qty_of(words[3]));
        end
        "exec": begin
          need(words, 4);
          send(EV_EXECUTE, locate_of(words[1]), 0, order_of(words[2]), 0, qty_of(words[3]));
        end
        "del": begin
          need(words, 3);
          send(EV_DELETE, locate_of(words[1]), 0, order_of(words[2]), 0, 0);
        end
        "repl": begin
          need(words, 5);
          send(EV_REPLACE, locate_of(words[1]), 0, order_of(words[2]), price_of(words[3]), qty_of(
               words[4]));
        end
        "clear": begin
          need(words, 2);
          send(EV_CLEAR, locate_of(words[1]), 0, 0, 0, 0);
        end
        "live": begin
          need(words, 2);
          send(EV_LIVE, locate_of(words[1]), 0, 0, 0, 0);
        end
        "raw": begin
          need(words, 7);
          send(field(words[1], 0, 15, "type"), locate_of(words[2]), side_of(words[3]), order_of(
               words[4]), price_of(words[5]), qty_of(words[6]));
        end
        "gap": begin
          need(words, 2);
          next_seq += count_of(words[1]);
        end
        "idle": begin
          need(words, 2);
          env.feed.push_idle(field(words[1], 0, 32'h7FFF_FFFF, "idle cycles"));
        end
        "hold": begin
          need(words, 1);
          env.feed.push_ready(-1);
        end
        "release": begin
          need(words, 1);
          env.feed.push_ready(100);
        end
        "ready": begin
          need(words, 2);
          env.feed.push_ready(field(words[1], 0, 100, "ready percentage"));
        end
        "stale": begin
          need(words, 2);
          env.mark_stale(book_of(words[1]));
        end
        "reset": begin
          need(words, 1);
          env.feed.wait_done();
          env.reset_block(4);
        end
        "quiesce": begin
          need(words, 1);
          env.quiesce();
        end
        "expect_updates": begin
          need(words, 2);
          settle();
          expect_value("updates", env.strategy.received - updates_at_start, count_of(words[1]));
        end
        "expect_counter": begin
          need(words, 3);
          settle();
          env.csr.read_counter(words[1], value);
          expect_value({"counter ", words[1]}, value, number(words[2]));
        end
        "expect_counter_at_least", "expect_counter_at_most": begin
          need(words, 3);
          relation = words[0].substr(15, words[0].len() - 1);
          settle();
          env.csr.read_counter(words[1], value);
          expect_bound({"counter ", words[1]}, value, relation, number(words[2]));
        end
        "expect_stash_used", "expect_stash_used_at_least", "expect_stash_used_at_most": begin
          need(words, 2);
          settle();
          env.read_stash_used(used);
          if (words[0] == "expect_stash_used") begin
            expect_value("stash entries in use", used, field(words[1], 0, STASH_ENTRIES, "stash"));
          end else begin
            relation = words[0].substr(18, words[0].len() - 1);
            expect_bound("stash entries in use", used, relation, field(
                         words[1], 0, STASH_ENTRIES, "stash"));
          end
        end
        "expect_exc_count": begin
          need(words, 2);
          settle();
          env.csr.exception_count(queued);
          expect_value("exceptions queued", queued + env.exceptions.popped, count_of(words[1]));
        end
        "watch_clear": begin
          need(words, 4);
          poll_interval = field(words[2], 0, 100000, "poll interval");
          watch_limit   = field(words[3], 1, 32'h7FFF_FFFF, "watch limit");
          watch.start(watched_book(words[1]), locate_of(words[1]), next_seq, next_timestamp,
                      poll_interval, watch_limit);
          next_seq++;
          next_timestamp++;
        end
        "watch_wait": begin
          need(words, 2);
          watch.wait_for(watched_book(words[1]));
        end
        "expect_watch_pending": begin
          need(words, 2);
          if (!watch.pending(watched_book(words[1]))) begin
            fail($sformatf("the CLEAR of book %0d is no longer waiting", watched_book(words[1])));
          end
          $display("line %0d: CLEAR of book %0d still waiting as expected", line_number,
                   watched_book(words[1]));
        end
        "expect_book_register": begin
          need(words, 4);
          if (words[2].substr(0, 4) != "BOOK_") begin
            fail($sformatf("'%s' is not a book register", words[2]));
          end
          env.drain_pipeline();
          watch.read_book(book_of(words[1]), words[2], used);
          expect_value($sformatf("book %s %s", words[1], words[2]), used, count_of(words[3]));
        end
        default: fail($sformatf("unknown command '%s'", words[0]));
      endcase
    end
    $fclose(handle);
    if (watch.active() > 0) fail("a CLEAR watch is still polling at the end of the case");
    if (commands == 0) begin
      line_number = 0;
      fail("the case file holds no command");
    end
    $display("case %s: %0d lines read, %0d commands", path, line_number, commands);
  endtask

endclass
