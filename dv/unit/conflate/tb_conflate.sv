// Conflation unit testbench

module tb_conflate;
  import gob_pkg::*;

  localparam int unsigned SIDES = 2 * NUM_BOOKS;
  localparam int unsigned HOLD_CYCLES = 10000;
  localparam int unsigned WATCHDOG = 400000;

  // Older views that may still leave after a hold, only the beat already on the output
  localparam int unsigned EARLY_BEATS = 1;

  // Every dirty side, plus those older views
  localparam int unsigned PUBLISH_BOUND = 2 * NUM_BOOKS + 6;

  // Expected beat of one side, keyed by its write
  typedef struct packed {
    logic [BOOK_W-1:0]   book;
    logic [LOCATE_W-1:0] locate;
    logic [1:0]          state;
    logic [TS_W-1:0]     timestamp;
    gob_view_t           view;
  } expect_t;

  logic clk;
  logic rst_n;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [511:0] m_axis_tdata;
  logic m_axis_tlast;
  logic init_done;

  gob_book_if book_bus ();
  gob_view_if view_bus ();
  gob_stat_if stat_bus ();

  gob_conflate u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .book         (book_bus.reader),
      .view         (view_bus.conflate),
      .stat         (stat_bus.conflate),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .init_done    (init_done)
  );

  // Reference model state
  expect_t                 written        [bit     [32:0]];
  int unsigned             latest_seq     [SIDES];
  int unsigned             last_sent      [SIDES];
  int unsigned             write_cycle    [bit     [32:0]];
  int unsigned             pending_seq    [SIDES]          [$];
  int unsigned             pending_sent   [SIDES]          [$];
  int unsigned             beats_after    [SIDES];

  // Gap model: a flag per side at the start of this cycle and of the one before, and the
  // number of gaps before each of those cycles
  bit          [SIDES-1:0] gap_flags;
  bit          [SIDES-1:0] gap_flags_prev;
  int unsigned             gaps_seen;
  int unsigned             gaps_seen_prev;
  int unsigned             out_gap_count;
  int unsigned             gap_errors;
  int unsigned             last_gap_cycle;

  // Beats taken, for the directed gap cases
  typedef struct {
    int unsigned book;
    bit          side;
    bit          gap;
    int unsigned cycle;
  } taken_t;
  taken_t      taken_log        [$];
  int unsigned next_seq;
  int unsigned cycle;
  int unsigned beats;
  int unsigned direct_pulses;
  int unsigned sent_pulses;
  int unsigned conflated_pulses;
  int unsigned worst_delay;
  int unsigned errors;
  bit          prev_valid;
  bit          prev_handshake;
  bit          check_latency;
  int unsigned latency_limit;
  bit          count_after;
  int unsigned watch_book;
  int unsigned pop_cycle;
  bit          pop_seen;
  int unsigned format_cycle;
  bit          format_seen;
  string       test_name;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL tb_conflate: watchdog at cycle %0d", cycle);
    end
  end

  function automatic int unsigned side_key(input int unsigned book, input int unsigned side);
    return 2 * book + side;
  endfunction

  function automatic gob_view_t random_view();
    logic [VIEW_W-1:0] bits;
    for (int unsigned chunk = 0; chunk < VIEW_W; chunk += 32) begin
      bits[chunk+:32] = $urandom;
    end
    return gob_view_t'(bits);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Clear the model and pulse reset
  task automatic reset_all();
    view_bus.valid     = 1'b0;
    view_bus.side_mask = 2'b00;
    view_bus.book      = '0;
    book_bus.tracked   = 1'b0;
    book_bus.book      = '0;
    book_bus.gap       = 1'b0;
    book_bus.offset    = '0;
    book_bus.price_ok  = 1'b0;
    book_bus.base      = '0;
    m_axis_tready      = 1'b1;
    rst_n              = 1'b0;
    written.delete();
    write_cycle.delete();
    for (int unsigned key = 0; key < SIDES; key++) begin
      latest_seq[key]  = 0;
      last_sent[key]   = 0;
      beats_after[key] = 0;
      pending_seq[key].delete();
      pending_sent[key].delete();
    end
    gap_flags      = '0;
    gap_flags_prev = '0;
    gaps_seen      = 0;
    gaps_seen_prev = 0;
    out_gap_count  = 0;
    taken_log.delete();
    beats            = 0;
    direct_pulses    = 0;
    sent_pulses      = 0;
    conflated_pulses = 0;
    worst_delay      = 0;
    check_latency    = 1'b0;
    count_after      = 1'b0;
    pop_seen         = 1'b0;
    format_seen      = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
  endtask

  // Drive one cycle of S12 view inputs and the S3 gap of a new beat; call at a falling edge.
  // A gap comes with tracked and untracked beats alike.
  task automatic drive(input bit valid, input int unsigned book, input logic [1:0] mask,
                       input bit gap, input bit tracked);
    book_bus.gap     = gap;
    book_bus.tracked = tracked;
    book_bus.book    = BOOK_W'($urandom);
    if (valid && mask != 2'b00) begin
      next_seq++;
      view_bus.valid     = 1'b1;
      view_bus.side_mask = mask;
      view_bus.book      = BOOK_W'(book);
      view_bus.locate    = LOCATE_W'($urandom);
      view_bus.state     = gob_state_e'($urandom_range(2));
      view_bus.seq       = next_seq;
      view_bus.timestamp = {$urandom, $urandom};
      view_bus.view[0]   = random_view();
      view_bus.view[1]   = random_view();
    end else begin
      view_bus.valid     = 1'b0;
      view_bus.side_mask = 2'b00;
      view_bus.book      = BOOK_W'($urandom);
    end
  endtask

  // A gap alone, in a cycle with no view change
  task automatic gap_cycle();
    drive(1'b0, 0, 2'b00, 1'b1, $urandom_range(1));
    @(negedge clk);
  endtask

  task automatic idle_cycle();
    drive(1'b0, 0, 2'b00, 1'b0, 1'b0);
    @(negedge clk);
  endtask

  // Record the S12 inputs of this cycle in the model
  always @(posedge clk) begin
    if (rst_n && view_bus.valid && view_bus.side_mask != 2'b00) begin
      for (int unsigned side = 0; side < 2; side++) begin
        if (view_bus.side_mask[side]) begin
          expect_t entry;
          int unsigned key;
          key                                   = side_key(view_bus.book, side);
          entry.book                            = view_bus.book;
          entry.locate                          = view_bus.locate;
          entry.state                           = view_bus.state;
          entry.timestamp                       = view_bus.timestamp;
          entry.view                            = view_bus.view[side];
          written[{view_bus.seq, 1'(side)}]     = entry;
          write_cycle[{view_bus.seq, 1'(side)}] = cycle;
          latest_seq[key]                       = view_bus.seq;
          pending_seq[key].push_back(view_bus.seq);
          pending_sent[key].push_back(beats);
        end
      end
    end
  end

  // Check every beat against the model
  always @(posedge clk) begin
    gob_update_t beat;
    bit          new_beat;
    bit          want_gap;
    int unsigned key;
    expect_t     entry;
    if (!rst_n) begin
      prev_valid     = 1'b0;
      prev_handshake = 1'b0;
    end else begin
      beat     = gob_update_t'(m_axis_tdata);
      new_beat = m_axis_tvalid && (!prev_valid || prev_handshake);

      // A new beat was formatted in the cycle before, and carries its side's flag as it stood
      // then, with the gap count of that cycle
      if (new_beat) begin
        key           = side_key(beat.book, beat.side);
        want_gap      = gap_flags_prev[key];
        out_gap_count = gaps_seen_prev;
        if (beat.gap != want_gap) begin
          gap_errors++;
          fail($sformatf(
               "book %0d side %0d gap %0d, expected %0d", beat.book, beat.side, beat.gap, want_gap
               ));
        end
        if (check_latency && written.exists({beat.seq, beat.side})) begin
          if (cycle - write_cycle[{beat.seq, beat.side}] > latency_limit) begin
            fail($sformatf(
                 "book %0d side %0d seq %0d took %0d cycles from S12",
                 beat.book,
                 beat.side,
                 beat.seq,
                 cycle - write_cycle[{beat.seq, beat.side}]
                 ));
          end
        end
      end

      if (m_axis_tvalid && !m_axis_tlast) begin
        fail("tlast low");
      end

      // Contents, order and sequence at the handshake
      if (m_axis_tvalid && m_axis_tready) begin
        key = side_key(beat.book, beat.side);
        if (!written.exists({beat.seq, beat.side})) begin
          fail($sformatf(
               "beat of book %0d side %0d seq %0d was never written", beat.book, beat.side, beat.seq
               ));
        end else begin
          entry = written[{beat.seq, beat.side}];
          if (entry.book != beat.book[BOOK_W-1:0] || entry.locate != beat.locate
              || entry.state != beat.state || entry.timestamp != beat.timestamp
              || entry.view.nlevels != beat.nlevels || entry.view.best_price != beat.best_price
              || entry.view.best_qty != beat.best_qty
              || entry.view.best_count != beat.best_count || entry.view.depth != beat.depth) begin
            fail($sformatf(
                 "beat of book %0d side %0d seq %0d differs from its view",
                 beat.book,
                 beat.side,
                 beat.seq
                 ));
          end
        end
        if (beat.seq <= last_sent[key]) begin
          fail($sformatf(
               "book %0d side %0d sent seq %0d after %0d",
               beat.book,
               beat.side,
               beat.seq,
               last_sent[key]
               ));
        end
        if (beat.msg_seq != beats) begin
          fail($sformatf("msg_seq %0d, expected %0d", beat.msg_seq, beats));
        end
        if (beat.reserved != '0) begin
          fail("reserved bits set");
        end
        last_sent[key] = beat.seq;
        taken_log.push_back('{book: beat.book, side: beat.side, gap: beat.gap, cycle: cycle});
        if (count_after) begin
          beats_after[key]++;
        end

        // Publication delay in beats for every write this beat covers
        while (pending_seq[key].size() > 0 && pending_seq[key][0] <= beat.seq) begin
          if (beats + 1 - pending_sent[key][0] > worst_delay) begin
            worst_delay = beats + 1 - pending_sent[key][0];
          end
          if (beats + 1 - pending_sent[key][0] > PUBLISH_BOUND) begin
            fail($sformatf(
                 "book %0d side %0d seq %0d published after %0d beats, bound %0d",
                 beat.book,
                 beat.side,
                 pending_seq[key][0],
                 beats + 1 - pending_sent[key][0],
                 PUBLISH_BOUND
                 ));
          end
          void'(pending_seq[key].pop_front());
          void'(pending_sent[key].pop_front());
        end
        beats++;
      end

      // Step the gap model: a gap flags every side and wins over a clear, and a taken update
      // that carried its flag clears it unless a gap was found since its format
      // A clear in the format cycle comes before that cycle's format
      gap_flags_prev = gap_flags;
      gaps_seen_prev = gaps_seen;
      if (m_axis_tvalid && m_axis_tready && beat.gap && (out_gap_count == gaps_seen)) begin
        gap_flags_prev[side_key(beat.book, beat.side)] = 1'b0;
        if (!book_bus.gap) begin
          gap_flags[side_key(beat.book, beat.side)] = 1'b0;
        end
      end
      if (book_bus.gap) begin
        gap_flags = '1;
        gaps_seen++;
        last_gap_cycle = cycle;
      end

      prev_valid     = m_axis_tvalid;
      prev_handshake = m_axis_tvalid && m_axis_tready;
    end
  end

  // Counter pulses
  always @(posedge clk) begin
    if (rst_n) begin
      sent_pulses += 32'(stat_bus.upd_sent);
      direct_pulses += 32'(stat_bus.upd_direct);
      conflated_pulses += 32'(stat_bus.upd_conflated);
    end
  end

  // Watch pops of one book, only to confirm that the directed case met its cycle
  always @(posedge clk) begin
    if (rst_n && u_dut.pop && 32'(u_dut.pop_book) == watch_book && !pop_seen) begin
      pop_seen  = 1'b1;
      pop_cycle = cycle;
    end
  end

  // Format cycle of the first beat of the watched book, one before it is presented
  always @(posedge clk) begin
    if (rst_n && count_after && m_axis_tvalid && (!prev_valid || prev_handshake)
        && 32'(m_axis_tdata[24:16]) == watch_book && !format_seen) begin
      format_seen  = 1'b1;
      format_cycle = cycle - 1;
    end
  end

  // Wait until the output has been quiet for a while, then check that nothing was lost
  task automatic quiesce(input string label);
    int unsigned quiet;
    quiet = 0;
    m_axis_tready = 1'b1;
    while (quiet < 64) begin
      idle_cycle();
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
    for (int unsigned key = 0; key < SIDES; key++) begin
      if (last_sent[key] != latest_seq[key]) begin
        fail($sformatf(
             "%s: book %0d side %0d last sent seq %0d, latest %0d",
             label,
             key / 2,
             key % 2,
             last_sent[key],
             latest_seq[key]
             ));
      end
      if (pending_seq[key].size() != 0) begin
        fail($sformatf("%s: book %0d side %0d has unsent writes", label, key / 2, key % 2));
      end
    end
    if (sent_pulses != beats) begin
      fail($sformatf("%s: %0d upd_sent pulses for %0d beats", label, sent_pulses, beats));
    end
    $display("%s: %0d beats, worst publication delay %0d beats, %0d conflated", label, beats,
             worst_delay, conflated_pulses);
  endtask

  // Hold the output under random changes, then every dirty side goes out once
  task automatic test_hold();
    int unsigned changed;
    int unsigned extra;
    $display("hold: output held for %0d cycles", HOLD_CYCLES);
    reset_all();
    m_axis_tready = 1'b0;
    for (int unsigned step = 0; step < HOLD_CYCLES; step++) begin
      logic [1:0] mask;
      mask = ($urandom_range(9) == 0) ? 2'b11 : ($urandom_range(1) ? 2'b10 : 2'b01);
      drive($urandom_range(3) != 0, $urandom_range(NUM_BOOKS - 1), mask, $urandom_range(15) == 0,
            1'b1);
      @(negedge clk);
      if (step % 2500 == 0) begin
        $display("hold: cycle %0d of the hold, %0d beats so far", step, beats);
      end
    end
    if (beats != 0) begin
      fail("a beat was sent while the output was held");
    end
    drive(1'b0, 0, 2'b00, 1'b0, 1'b0);
    count_after = 1'b1;
    quiesce("hold");
    changed = 0;
    extra   = 0;
    for (int unsigned key = 0; key < SIDES; key++) begin
      if (latest_seq[key] != 0) begin
        changed++;
      end
      if (beats_after[key] > 1) begin
        extra += beats_after[key] - 1;
      end
      if (latest_seq[key] != 0 && beats_after[key] == 0) begin
        fail($sformatf("hold: book %0d side %0d never published", key / 2, key % 2));
      end
    end
    if (extra > EARLY_BEATS) begin
      fail($sformatf(
           "hold: %0d sides sent more than once beyond the %0d early beats", extra, EARLY_BEATS));
    end
    $display("hold: %0d dirty sides, %0d beats, %0d early beats", changed, beats, extra);
  endtask

  // A change of book A around the cycle in which A is popped
  task automatic test_pop_change();
    int unsigned seq_second;
    int unsigned change_cycle;
    int unsigned a_beats;
    int unsigned met;
    int unsigned replaced;
    $display("pop_change: sweep a change of one book across its pop");
    met      = 0;
    replaced = 0;
    for (int unsigned run = 0; run < 32; run++) begin
      int unsigned offset;
      bit          held;
      offset = run % 16;
      held   = (run >= 16);
      reset_all();
      watch_book    = 7;
      m_axis_tready = 1'b0;

      // Fill the output queue, or leave room so that A is popped while the output is held
      for (int unsigned filler = 0; filler < (held ? 4 : 6); filler++) begin
        drive(1'b1, watch_book + 1 + filler, 2'b01, 1'b0, 1'b1);
        @(negedge clk);
      end
      drive(1'b1, watch_book, 2'b01, 1'b0, 1'b1);
      @(negedge clk);
      if (!held) begin
        repeat (8) idle_cycle();
        m_axis_tready = 1'b1;
      end

      // Change A again after the offset
      count_after = 1'b1;
      repeat (offset) idle_cycle();
      drive(1'b1, watch_book, 2'b01, 1'b0, 1'b1);
      seq_second   = next_seq;
      change_cycle = cycle;
      @(negedge clk);
      repeat (10) idle_cycle();
      quiesce($sformatf("pop_change run %0d", run));

      // Before the pop the change conflates, and from the pop until A's beat is formatted it
      // replaces the view on its way out. A change from the format cycle on goes out again.
      a_beats = beats_after[side_key(watch_book, 0)];
      $display("pop_change run %0d: change at pop %0d, format at pop %0d, %0d beats of A", run,
               int'(change_cycle) - int'(pop_cycle), int'(format_cycle) - int'(pop_cycle), a_beats);
      if (!pop_seen || !format_seen) begin
        fail("book A was never popped or formatted");
      end else if (change_cycle < format_cycle) begin
        if (conflated_pulses != 1 || a_beats != 1) begin
          fail($sformatf(
               "change %0d cycles from the pop: %0d conflated, %0d beats of A",
               int'(change_cycle) - int'(pop_cycle),
               conflated_pulses,
               a_beats
               ));
        end
        replaced++;
      end else begin
        if (conflated_pulses != 0 || a_beats != 2) begin
          fail($sformatf(
               "change %0d cycles from the pop: %0d conflated, %0d beats of A",
               int'(change_cycle) - int'(pop_cycle),
               conflated_pulses,
               a_beats
               ));
        end
      end
      if (pop_seen && change_cycle == pop_cycle) begin
        met++;
      end
      if (last_sent[side_key(watch_book, 0)] != seq_second) begin
        fail($sformatf(
             "book A ended on seq %0d, not %0d", last_sent[side_key(watch_book, 0)], seq_second));
      end
    end
    if (met == 0) begin
      fail("no offset met the pop cycle");
    end
    $display("pop_change: %0d offsets replaced the queued view, %0d met the pop cycle", replaced,
             met);
  endtask

  // One update per cycle with tready high, and the direct-path latency
  task automatic test_direct();
    $display("direct: one single-side change a cycle, tready high");
    reset_all();
    check_latency = 1'b1;
    latency_limit = 2;
    for (int unsigned step = 0; step < 3000; step++) begin
      drive(1'b1, $urandom_range(NUM_BOOKS - 1), $urandom_range(1) ? 2'b10 : 2'b01, $urandom_range(7
            ) == 0, 1'b1);
      @(negedge clk);
      if (step > 4 && !m_axis_tvalid) begin
        fail("output idle under one change a cycle");
      end
    end
    quiesce("direct");
    if (beats != 3000 || direct_pulses != 3000) begin
      fail($sformatf("direct: %0d beats, %0d direct, expected 3000", beats, direct_pulses));
    end

    // Two-side changes between idle cycles cost at most one cycle
    $display("direct: two-side changes between idle cycles");
    latency_limit = 3;
    for (int unsigned step = 0; step < 3000; step++) begin
      if (step % 8 == 7) begin
        idle_cycle();
      end else begin
        drive(1'b1, $urandom_range(NUM_BOOKS - 1), (step % 8 == 0) ? 2'b11 : 2'b01, 1'b0, 1'b1);
        @(negedge clk);
      end
    end
    quiesce("direct two-side");
    if (direct_pulses != beats) begin
      fail($sformatf("direct two-side: %0d of %0d beats direct", direct_pulses, beats));
    end
    check_latency = 1'b0;
  endtask

  // Random backpressure soak with the publication bound
  task automatic test_soak();
    int unsigned duty;
    $display("soak: random changes and backpressure");
    reset_all();
    duty = 100;
    for (int unsigned step = 0; step < 60000; step++) begin
      int unsigned book;
      logic [1:0] mask;
      if (step % 3000 == 0) begin
        case ($urandom_range(
            4
        ))
          0: duty = 100;
          1: duty = 90;
          2: duty = 50;
          3: duty = 10;
          default: duty = 0;
        endcase
        $display("soak: cycle %0d, tready duty %0d%%, %0d beats, worst delay %0d", step, duty,
                 beats, worst_delay);
      end
      m_axis_tready = ($urandom_range(99) < duty);

      // Reset once under traffic; the model starts again with it
      if (step == 30000) begin
        $display("soak: reset under traffic with %0d beats sent", beats);
        reset_all();
        m_axis_tready = ($urandom_range(99) < duty);
      end

      book = ($urandom_range(1) == 0) ? $urandom_range(7) : $urandom_range(NUM_BOOKS - 1);
      mask = ($urandom_range(9) == 0) ? 2'b11 : ($urandom_range(1) ? 2'b10 : 2'b01);
      drive($urandom_range(9) < 7, book, mask, $urandom_range(15) == 0, $urandom_range(9) != 0);
      @(negedge clk);
    end
    drive(1'b0, 0, 2'b00, 1'b0, 1'b0);
    quiesce("soak");
    if (worst_delay > PUBLISH_BOUND) begin
      fail($sformatf("soak: publication took %0d beats, bound %0d", worst_delay, PUBLISH_BOUND));
    end
  endtask

  // Hold over more dirty books than the FIFO head holds, then count the beats exactly
  task automatic test_many_books();
    int unsigned sizes[5];
    sizes = '{4, 40, 41, 48, NUM_BOOKS - 1};
    $display("many_books: one side of many books under a hold");
    foreach (sizes[run]) begin
      int unsigned books;
      int unsigned expected;
      books = (sizes[run] < NUM_BOOKS) ? sizes[run] : NUM_BOOKS - 1;
      reset_all();
      m_axis_tready = 1'b0;

      // Change the last book first, so its beat is the one already offered
      drive(1'b1, books, 2'b01, 1'b0, 1'b1);
      @(negedge clk);
      for (int unsigned book = 0; book < books; book++) begin
        drive(1'b1, book, 2'b01, 1'b0, 1'b1);
        @(negedge clk);
      end
      repeat (2000) idle_cycle();
      if (beats != 0) begin
        fail("many_books: a beat was sent while the output was held");
      end

      // Release and count
      count_after = 1'b1;
      quiesce($sformatf("many_books %0d", books));
      expected = books + 1;
      if (beats != expected) begin
        fail($sformatf(
             "many_books: %0d books changed, %0d beats, expected %0d", books + 1, beats, expected));
      end
    end

    // Both sides of every book twice under a hold. The first bid beat is already offered with
    // its old view when the second change comes, so it goes out twice.
    $display("many_books: both sides of all %0d books twice under a hold", NUM_BOOKS);
    reset_all();
    m_axis_tready = 1'b0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
        drive(1'b1, book, 2'b11, 1'b0, 1'b1);
        @(negedge clk);
      end
    end
    repeat (2000) idle_cycle();
    count_after = 1'b1;
    quiesce("many_books all");
    if (beats != SIDES + 1) begin
      fail($sformatf("many_books all: %0d beats, expected %0d", beats, SIDES + 1));
    end
  endtask

  // Gap flag of the last taken beat of one side
  function automatic bit last_gap(input int unsigned book, input bit side,
                                  output int unsigned when);
    for (int index = int'(taken_log.size()) - 1; index >= 0; index--) begin
      if (taken_log[index].book == book && taken_log[index].side == side) begin
        when = taken_log[index].cycle;
        return taken_log[index].gap;
      end
    end
    when = 0;
    fail($sformatf("book %0d side %0d has no taken beat", book, side));
    return 1'b0;
  endfunction

  task automatic expect_gap(input string label, input int unsigned book, input bit want);
    int unsigned when;
    bit          got;
    got = last_gap(book, 1'b0, when);
    $display("gap: %s, book %0d bid published with gap %0d", label, book, got);
    if (got != want) begin
      fail($sformatf("gap: %s, book %0d gap %0d, expected %0d", label, book, got, want));
    end
  endtask

  // Publish one bid change of a book and let it out
  task automatic publish_bid(input int unsigned book);
    drive(1'b1, book, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    quiesce($sformatf("gap publish %0d", book));
  endtask

  // Directed gap cases at the output
  task automatic test_gap();
    int unsigned book;
    int unsigned when;
    book = (NUM_BOOKS > 3) ? 3 : NUM_BOOKS - 1;

    // A gap while the output is held flags every side, whether or not it was changed
    $display("gap: a gap with the output held");
    reset_all();
    m_axis_tready = 1'b0;
    drive(1'b1, 0, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    drive(1'b1, 1, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    repeat (4) idle_cycle();
    gap_cycle();
    drive(1'b1, 2 % NUM_BOOKS, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    repeat (200) idle_cycle();
    quiesce("gap held");
    expect_gap("formatted before the gap", 0, 1'b0);
    expect_gap("formatted after the gap", 1, 1'b1);
    publish_bid(0);
    expect_gap("first update after the gap", 0, 1'b1);
    publish_bid(0);
    expect_gap("second update after the gap", 0, 1'b0);
    publish_bid(1);
    expect_gap("update after a flagged one", 1, 1'b0);
    publish_bid(book);
    expect_gap("side never changed", book, 1'b1);

    // A second gap while a flagged update waits at the output keeps the flag
    $display("gap: a second gap while a flagged update waits");
    reset_all();
    gap_cycle();
    m_axis_tready = 1'b0;
    drive(1'b1, book, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    repeat (4) idle_cycle();
    gap_cycle();
    repeat (4) idle_cycle();
    quiesce("gap second");
    expect_gap("flagged update held over a second gap", book, 1'b1);
    publish_bid(book);
    expect_gap("next update after the second gap", book, 1'b1);
    publish_bid(book);
    expect_gap("update after that", book, 1'b0);

    // A gap in the cycle that takes a flagged update wins over the clear
    $display("gap: a set and a clear in one cycle");
    reset_all();
    gap_cycle();
    m_axis_tready = 1'b0;
    drive(1'b1, book, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    repeat (4) idle_cycle();
    m_axis_tready = 1'b1;
    gap_cycle();
    repeat (4) idle_cycle();
    quiesce("gap same cycle");
    if (!last_gap(book, 1'b0, when) || when != last_gap_cycle) begin
      fail($sformatf(
           "gap: the flagged update was taken at cycle %0d, the gap came at %0d",
           when,
           last_gap_cycle
           ));
    end
    publish_bid(book);
    expect_gap("update after a set met a clear", book, 1'b1);
    publish_bid(book);
    expect_gap("update after that", book, 1'b0);

    // The clear alone, one cycle before a gap
    $display("gap: a clear one cycle before a gap");
    reset_all();
    gap_cycle();
    m_axis_tready = 1'b0;
    drive(1'b1, book, 2'b01, 1'b0, 1'b1);
    @(negedge clk);
    repeat (4) idle_cycle();
    m_axis_tready = 1'b1;
    idle_cycle();
    gap_cycle();
    quiesce("gap clear first");
    publish_bid(book);
    expect_gap("update after a clear then a gap", book, 1'b1);
    if (gap_errors != 0) begin
      fail($sformatf("gap: %0d beats differ from the gap model", gap_errors));
    end
  endtask

  initial begin
    cycle    = 0;
    next_seq = 0;
    errors   = 0;
    gap_errors = 0;
    rst_n    = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    @(negedge clk);
    if (test_name == "hold" || test_name == "all") test_hold();
    if (test_name == "pop_change" || test_name == "all") begin
      if (NUM_BOOKS >= 16) begin
        test_pop_change();
      end else begin
        $display("pop_change: skipped, it needs 16 books");
      end
    end
    if (test_name == "many_books" || test_name == "all") test_many_books();
    if (test_name == "direct" || test_name == "all") test_direct();
    if (test_name == "soak" || test_name == "all") test_soak();
    if (test_name == "gap" || test_name == "all") test_gap();
    if (errors == 0) begin
      $display("PASS tb_conflate %s", test_name);
    end else begin
      $display("FAIL tb_conflate %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
