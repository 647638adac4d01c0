// Directed case-file runner

class gob_case_runner;

  gob_env          env;
  int unsigned     next_seq;
  longint unsigned next_timestamp;
  longint          updates_at_start;
  int              line_number;
  string           file_name;

  function new(gob_env env);
    this.env       = env;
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
    if (text.len() > start + 1 && text[start] == "0" && (text[start+1] == "x" || text[start+1] == "X"))
    begin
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
    string           words  [$];
    int unsigned     queued;
    longint unsigned value;

    file_name = path;
    handle    = $fopen(resolve(path), "r");
    if (handle == 0) tb_finish_fail({"cannot open case file ", path});
    updates_at_start = env.strategy.received;
    line_number      = 0;
    $display("case %s", path);

    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) break;
      line_number++;
      split(line, words);
      if (words.size() == 0) continue;

      case (words[0])
        "dir": begin
          need(words, 3);
          env.set_directory(number(words[1]), number(words[2]), 1);
        end
        "dir_refused": begin
          need(words, 3);
          if (env.model.directory_outcome(number(words[1]), number(words[2]), 1) != DIR_REFUSED) begin
            fail("the model takes this directory write, which the case expects to be refused");
          end
          env.set_directory(number(words[1]), number(words[2]), 1);
        end
        "drain_exceptions": begin
          settle();
          env.exceptions.drain();
        end
        "expect_book": begin
          need(words, 2);
          settle();
          env.check_book_state(number(words[1]));
        end
        "undir": begin
          need(words, 2);
          env.set_directory(number(words[1]), 0, 0);
        end
        "base": begin
          need(words, 3);
          env.set_base(number(words[1]), number(words[2]));
        end
        "add": begin
          need(words, 6);
          send(EV_ADD, number(words[1]), side_of(words[2]), number(words[3]), number(words[4]),
               number(words[5]));
        end
        "cancel": begin
          need(words, 4);
          send(EV_CANCEL, number(words[1]), 0, number(words[2]), 0, number(words[3]));
        end
        "exec": begin
          need(words, 4);
          send(EV_EXECUTE, number(words[1]), 0, number(words[2]), 0, number(words[3]));
        end
        "del": begin
          need(words, 3);
          send(EV_DELETE, number(words[1]), 0, number(words[2]), 0, 0);
        end
        "repl": begin
          need(words, 5);
          send(EV_REPLACE, number(words[1]), 0, number(words[2]), number(words[3]), number(words[4]
               ));
        end
        "clear": begin
          need(words, 2);
          send(EV_CLEAR, number(words[1]), 0, 0, 0, 0);
        end
        "live": begin
          need(words, 2);
          send(EV_LIVE, number(words[1]), 0, 0, 0, 0);
        end
        "raw": begin
          need(words, 7);
          send(number(words[1]), number(words[2]), side_of(words[3]), number(words[4]), number(
               words[5]), number(words[6]));
        end
        "gap": begin
          need(words, 2);
          next_seq += number(words[1]);
        end
        "idle": begin
          need(words, 2);
          env.feed.push_idle(number(words[1]));
        end
        "hold": env.feed.push_ready(-1);
        "release": env.feed.push_ready(100);
        "ready": begin
          need(words, 2);
          env.feed.push_ready(number(words[1]));
        end
        "stale": begin
          need(words, 2);
          env.mark_stale(number(words[1]));
        end
        "reset": begin
          env.feed.wait_done();
          env.reset_block(4);
        end
        "quiesce": env.quiesce();
        "expect_updates": begin
          need(words, 2);
          settle();
          expect_value("updates", env.strategy.received - updates_at_start, number(words[1]));
        end
        "expect_counter": begin
          need(words, 3);
          settle();
          env.csr.read_counter(words[1], value);
          expect_value({"counter ", words[1]}, value, number(words[2]));
        end
        "expect_exc_count": begin
          need(words, 2);
          settle();
          env.csr.exception_count(queued);
          expect_value("exceptions queued", queued + env.exceptions.popped, number(words[1]));
        end
        default: fail($sformatf("unknown command '%s'", words[0]));
      endcase
    end
    $fclose(handle);
    $display("case %s: %0d lines read", path, line_number);
  endtask

endclass
