// Ingress unit test

module gob_ingress_tb
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
);

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned PHASE_BEATS = 4_000;
  localparam int unsigned TEST_BOOKS = (NUM_BOOKS < 8) ? NUM_BOOKS : 8;
  localparam int unsigned CSR_READ_LIMIT = 64;
  localparam int unsigned PRICE_TICKS = FAR_LEVELS ? RANGE_TICKS : WIN_TICKS;

  typedef struct {
    int unsigned    effective;
    gob_dir_entry_t entry;
  } dir_change_t;

  typedef struct {
    int unsigned        effective;
    logic [PRICE_W-1:0] base;
  } base_change_t;

  logic         clk;
  logic         rst_n;
  logic         init_done_all;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [255:0] s_axis_tdata;
  logic         init_done;

  gob_evt_if evt ();
  gob_pipe_if pipe ();
  gob_book_if book ();
  gob_cfg_if cfg ();

  int unsigned         errors;
  int unsigned         cycle;
  int unsigned         checked_s3;
  int unsigned         replayed_s3;
  int unsigned         replay_remapped;
  int unsigned         checked_s5;
  int unsigned         tracked_s3;
  int unsigned         gaps_s3;
  int unsigned         price_ok_s5;

  // Reference directory and bases, each change with the first cycle that sees it
  dir_change_t         dir_history     [int unsigned][$];
  base_change_t        base_history    [int unsigned][$];

  // Issue model standing in for the hazard unit
  logic                accept_random;
  logic                replay_random;
  logic         [ 1:0] stolen_slot;
  gob_slot_t           replay_slot;
  int unsigned         issue_cycle     [1:STAGES];
  logic                expect_gap      [1:STAGES];
  logic                seq_seen;
  logic         [31:0] seq_expect;

  // Traffic shape
  int unsigned         accept_percent;
  int unsigned         offer_percent;
  int unsigned         replace_percent;
  int unsigned         replay_percent;
  int unsigned         locate_span;
  int unsigned         locate_high;
  logic                same_subbank;
  logic                feeding;
  int unsigned         beats_sent;
  logic         [31:0] next_seq;
  logic                beat_taken;
  logic                planned_free;
  int unsigned         held_back;
  int unsigned         held_back_run;

  gob_ingress #(
      .FAR_LEVELS(FAR_LEVELS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .init_done_all(init_done_all),
      .evt          (evt.ingress),
      .pipe         (pipe.unit),
      .book         (book.ingress),
      .cfg          (cfg.ingress),
      .init_done    (init_done)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL gob_ingress_tb: watchdog after %0d cycles", cycle);
    end
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      errors++;
      if (errors < 20) begin
        $error("%s: got 0x%0h, expected 0x%0h (cycle %0d)", what, got, want, cycle);
      end
    end
  endtask

  // Reference lookups at a given cycle
  function automatic gob_dir_entry_t dir_at(input int unsigned locate, input int unsigned when);
    gob_dir_entry_t entry;
    entry = '0;
    if (dir_history.exists(locate)) begin
      for (int index = 0; index < dir_history[locate].size(); index++) begin
        if (dir_history[locate][index].effective <= when) begin
          entry = dir_history[locate][index].entry;
        end
      end
    end
    return entry;
  endfunction

  function automatic logic [PRICE_W-1:0] base_at(input int unsigned book_index,
                                                 input int unsigned when);
    logic [PRICE_W-1:0] base;
    base = '0;
    if (base_history.exists(book_index)) begin
      for (int index = 0; index < base_history[book_index].size(); index++) begin
        if (base_history[book_index][index].effective <= when) begin
          base = base_history[book_index][index].base;
        end
      end
    end
    return base;
  endfunction

  // Plan as the hazard unit does: a REPLACE second slot first, then a slot left for a register
  // read, then a beat
  always @* begin
    evt.add_planned  = evt.replace_accept;
    evt.steal_placed = evt.steal && !evt.replace_accept;
    evt.accept_next  = accept_random && !evt.replace_accept && !evt.steal;
  end

  // Hold no CLEAR
  assign evt.clear_wait        = 1'b0;
  assign evt.clear_wait_locate = '0;

  // Track the slots left for register reads up to S1
  always @(posedge clk) begin
    if (!rst_n) begin
      stolen_slot <= '0;
    end else begin
      stolen_slot <= {stolen_slot[0], evt.steal_placed};
    end
  end

  // Issue: new beat, REPLACE second slot, or a replay outside a slot left for a register read
  always @* begin
    pipe.s[1] = '0;
    if (evt.valid) begin
      pipe.s[1].valid = 1'b1;
      pipe.s[1].kind  = SLOT_EVENT;
      pipe.s[1].evt   = evt.evt;
    end else if (pipe.s[2].valid && pipe.s[2].kind == SLOT_EVENT
                 && pipe.s[2].evt.etype == EV_REPLACE) begin
      pipe.s[1].valid = 1'b1;
      pipe.s[1].kind  = SLOT_REPLACE_ADD;
      pipe.s[1].evt   = pipe.s[2].evt;
    end else if (replay_random && !stolen_slot[1]) begin
      pipe.s[1] = replay_slot;
    end
  end

  // Slot registers, book group captured at S3
  always @(posedge clk) begin
    for (int stage = STAGES; stage >= 2; stage--) begin
      pipe.s[stage]      <= pipe.s[stage-1];
      issue_cycle[stage] <= issue_cycle[stage-1];
      expect_gap[stage]  <= expect_gap[stage-1];
    end
    if (pipe.s[3].valid) begin
      pipe.s[4].tracked <= book.tracked;
      pipe.s[4].book    <= book.book;
      pipe.s[4].gap     <= book.gap;
    end
    if (!rst_n) begin
      for (int stage = 2; stage <= STAGES; stage++) begin
        pipe.s[stage] <= '0;
      end
    end
  end

  // Reference sequence check a cycle after the handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_seen <= 1'b0;
    end else if (evt.valid) begin
      seq_seen   <= 1'b1;
      seq_expect <= evt.evt.seq + 1;
    end
  end

  always @* begin
    issue_cycle[1] = cycle;
    expect_gap[1]  = evt.valid && seq_seen && (evt.evt.seq != seq_expect);
  end

  // Check the book result at S3 and the price at S5
  always @(negedge clk) begin
    gob_dir_entry_t               entry;
    logic                         in_range;
    logic                         want_tracked;
    logic           [ BOOK_W-1:0] want_book;
    logic           [PRICE_W-1:0] base;
    logic           [  PRICE_W:0] diff;

    if (rst_n && init_done) begin
      // Gap three cycles after its handshake, whatever slot S3 holds
      check("S3 gap", 64'(book.gap), 64'(expect_gap[3]));
      gaps_s3 += expect_gap[3];

      // Book at S3, from the directory for a new event and from its queue for a replayed one
      if (pipe.s[3].valid && pipe.s[3].kind == SLOT_EVENT && pipe.s[3].replay) begin
        check("S3 replay tracked", 64'(book.tracked), 64'(pipe.s[3].tracked));
        check("S3 replay book", 64'(book.book), 64'(pipe.s[3].book));
        if (dir_at(pipe.s[3].evt.locate, issue_cycle[3]) != {1'b1, 9'(pipe.s[3].book)}) begin
          replay_remapped++;
        end
        checked_s3++;
        replayed_s3++;
        tracked_s3++;
      end else if (pipe.s[3].valid && pipe.s[3].kind == SLOT_EVENT) begin
        in_range     = (32'(pipe.s[3].evt.locate) < DIR_LOCATES);
        entry        = dir_at(pipe.s[3].evt.locate, issue_cycle[3]);
        want_tracked = in_range && entry.valid;
        want_book    = want_tracked ? entry.book[BOOK_W-1:0] : '0;
        check("S3 tracked", 64'(book.tracked), 64'(want_tracked));
        check("S3 book", 64'(book.book), 64'(want_book));
        checked_s3++;
        tracked_s3 += want_tracked;
      end else if (pipe.s[3].valid && pipe.s[3].kind == SLOT_REPLACE_ADD) begin
        check("S3 replace tracked", 64'(book.tracked), 64'(pipe.s[4].tracked));
        check("S3 replace book", 64'(book.book), 64'(pipe.s[4].book));
      end else begin
        check("S3 idle tracked", 64'(book.tracked), 64'd0);
      end

      // Price at S5
      if (pipe.s[5].valid && pipe.s[5].tracked) begin
        base = base_at(pipe.s[5].book, issue_cycle[5] + 2);
        diff = {pipe.s[5].evt.price[PRICE_W-1], pipe.s[5].evt.price} - {base[PRICE_W-1], base};
        check("S5 base", 64'(book.base), 64'(base));
        check("S5 offset", 64'(book.offset), 64'(diff[OFFSET_W-1:0]));
        check("S5 price_ok", 64'(book.price_ok),
              64'(!diff[PRICE_W] && (diff[PRICE_W-1:0] < PRICE_TICKS)));
        checked_s5++;
        price_ok_s5 += book.price_ok;
      end else begin
        check("S5 idle price_ok", 64'(book.price_ok), 64'd0);
      end
    end
  end

  // Offer beats, hold each until taken
  function automatic logic [255:0] random_beat();
    gob_event_t                beat;
    int unsigned               book_index;
    logic        [PRICE_W-1:0] base;
    beat       = '0;
    beat.etype = ($urandom_range(0, 99) < replace_percent) ? EV_REPLACE : 4'($urandom_range(0, 8));
    if (replace_percent == 0 && beat.etype == EV_REPLACE) begin
      beat.etype = EV_ADD;
    end
    beat.side     = 1'($urandom);
    beat.flags    = 3'($urandom);
    beat.reserved = 8'($urandom);
    beat.locate   = 16'(locate_high + $urandom_range(0, locate_span - 1));
    beat.order_id = {$urandom, $urandom};
    book_index    = beat.locate % TEST_BOOKS;
    base          = base_at(book_index, cycle);
    case ($urandom_range(
        0, 9
    ))
      0:       beat.price = $urandom;
      1:       beat.price = 32'h7FFF_FFFF - $urandom_range(0, 3);
      2:       beat.price = 32'h8000_0000 + $urandom_range(0, 3);
      default: beat.price = base + 32'($signed($urandom_range(0, WIN_TICKS * 3)) - WIN_TICKS);
    endcase
    beat.qty       = $urandom;
    beat.seq       = next_seq;
    beat.timestamp = {$urandom, $urandom};
    return 256'(beat);
  endfunction

  always @(posedge clk) begin
    beat_taken <= s_axis_tvalid && s_axis_tready;
  end

  // Hold back a beat for a refused register read, one cycle at a time
  always @(posedge clk) begin
    planned_free <= rst_n && init_done_all && accept_random && !evt.replace_accept;
    if (rst_n && planned_free && !s_axis_tready) begin
      held_back     <= held_back + 1;
      held_back_run <= held_back_run + 1;
      if (held_back_run != 0) begin
        errors++;
        $error("tready held back for more than one cycle (cycle %0d)", cycle);
      end
    end else begin
      held_back_run <= 0;
    end
  end

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    beats_sent    = 0;
    next_seq      = 32'd1000;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        s_axis_tvalid = 1'b0;
      end else if (beat_taken) begin
        s_axis_tvalid = 1'b0;
        beats_sent++;
        next_seq = next_seq + (($urandom_range(0, 19) == 0) ? $urandom_range(2, 5) : 1);
      end
      if (rst_n && feeding && !s_axis_tvalid && ($urandom_range(0, 99) < offer_percent)) begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = random_beat();
      end
      accept_random       = ($urandom_range(0, 99) < accept_percent);
      replay_random       = ($urandom_range(0, 99) < replay_percent);
      replay_slot         = '0;
      replay_slot.valid   = 1'b1;
      replay_slot.kind    = SLOT_EVENT;
      replay_slot.replay  = 1'b1;
      replay_slot.tracked = 1'b1;
      replay_slot.book    = BOOK_W'($urandom_range(0, TEST_BOOKS - 1));
      replay_slot.evt     = gob_event_t'(random_beat());

      // Replay no REPLACE, because this issue model does not plan its second slot
      if (replay_slot.evt.etype == EV_REPLACE) begin
        replay_slot.evt.etype = EV_ADD;
      end
    end
  end

  // Register access as the control unit makes it, held until acknowledged
  task automatic dir_access(input logic write, input int unsigned locate,
                            input gob_dir_entry_t entry, output gob_dir_entry_t rdata,
                            output int unsigned waited);
    int unsigned start;
    start          = cycle;
    cfg.dir_req    = 1'b1;
    cfg.dir_we     = write;
    cfg.dir_locate = LOCATE_W'(locate);
    cfg.dir_wdata  = entry;
    do @(negedge clk); while (!cfg.dir_ack);
    rdata  = cfg.dir_rdata;
    waited = cycle - start;
    if (write) begin
      dir_history[locate].push_back('{effective: cycle, entry: entry});
    end
    @(posedge clk);
    #1 cfg.dir_req = 1'b0;
    @(negedge clk);
  endtask

  task automatic base_access(input logic write, input int unsigned book_index,
                             input logic [PRICE_W-1:0] base, output logic [PRICE_W-1:0] rdata,
                             output int unsigned waited);
    int unsigned start;
    start          = cycle;
    cfg.base_req   = 1'b1;
    cfg.base_we    = write;
    cfg.base_book  = BOOK_W'(book_index);
    cfg.base_wdata = base;
    do @(negedge clk); while (!cfg.base_ack);
    rdata  = cfg.base_rdata;
    waited = cycle - start;
    if (write) begin
      base_history[book_index].push_back('{effective: cycle, base: base});
    end
    @(posedge clk);
    #1 cfg.base_req = 1'b0;
    @(negedge clk);
  endtask

  // Program, read back and check one directory entry
  task automatic dir_write_check(input int unsigned locate, input gob_dir_entry_t entry);
    gob_dir_entry_t rdata;
    int unsigned    waited;
    dir_access(1'b1, locate, entry, rdata, waited);
    dir_access(1'b0, locate, '0, rdata, waited);
    check($sformatf("directory readback %0d", locate), 64'(rdata), 64'(entry));
    if (waited > CSR_READ_LIMIT) begin
      errors++;
      $error("directory read took %0d cycles", waited);
    end
  endtask

  // Run traffic while the registers change
  task automatic traffic_phase(input string name, input int unsigned beats,
                               input logic change_registers);
    gob_dir_entry_t               entry;
    gob_dir_entry_t               rdata;
    logic           [PRICE_W-1:0] base_rdata;
    int unsigned                  waited;
    int unsigned                  locate;
    int unsigned                  book_index;
    int unsigned                  longest;
    int unsigned                  target;
    $display("gob_ingress_tb: %s, %0d beats", name, beats);
    longest = 0;
    target  = beats_sent + beats;
    feeding = 1'b1;
    while (beats_sent < target) begin
      repeat ($urandom_range(0, 20)) @(negedge clk);
      if (change_registers) begin
        locate      = locate_high + $urandom_range(0, locate_span - 1);
        entry.valid = 1'($urandom);
        entry.book  = 9'($urandom_range(0, TEST_BOOKS - 1));
        if (32'(locate) < DIR_LOCATES) begin
          dir_access(1'b1, locate, entry, rdata, waited);
        end
        book_index = $urandom_range(0, TEST_BOOKS - 1);
        base_access(1'b1, book_index, $urandom, base_rdata, waited);
      end
      locate = locate_high + $urandom_range(0, locate_span - 1);
      if (32'(locate) < DIR_LOCATES) begin
        dir_access(1'b0, locate, '0, rdata, waited);
        check("directory read under load", 64'(rdata), 64'(dir_at(locate, cycle)));
        longest = (waited > longest) ? waited : longest;
      end
      book_index = $urandom_range(0, TEST_BOOKS - 1);
      base_access(1'b0, book_index, '0, base_rdata, waited);
      check("base read under load", 64'(base_rdata), 64'(base_at(book_index, cycle)));
      longest = (waited > longest) ? waited : longest;
    end
    feeding = 1'b0;
    repeat (STAGES + 4) @(negedge clk);
    $display("gob_ingress_tb: %s, longest register access %0d cycles", name, longest);
    if (longest > CSR_READ_LIMIT) begin
      errors++;
      $error("%s: register access took %0d cycles", name, longest);
    end
  endtask

  // Test sequence
  initial begin
    gob_dir_entry_t entry;
    int unsigned    walk_cycles;

    errors          = 0;
    cycle           = 0;
    held_back       = 0;
    held_back_run   = 0;
    checked_s3      = 0;
    replayed_s3     = 0;
    replay_remapped = 0;
    checked_s5      = 0;
    tracked_s3      = 0;
    gaps_s3         = 0;
    price_ok_s5     = 0;
    rst_n           = 1'b0;
    init_done_all   = 1'b0;
    feeding         = 1'b0;
    accept_percent  = 100;
    offer_percent   = 95;
    replace_percent = 10;
    replay_percent  = 0;
    locate_span     = 64;
    locate_high     = 0;
    same_subbank    = 1'b0;
    cfg.dir_req     = 1'b0;
    cfg.dir_we      = 1'b0;
    cfg.dir_locate  = '0;
    cfg.dir_wdata   = '0;
    cfg.base_req    = 1'b0;
    cfg.base_we     = 1'b0;
    cfg.base_book   = '0;
    cfg.base_wdata  = '0;

    $display("gob_ingress_tb: reset and init walk, price range %0d ticks", PRICE_TICKS);
    repeat (4) @(negedge clk);
    check("tready in reset", 64'(s_axis_tready), 64'd0);
    rst_n = 1'b1;
    feeding = 1'b1;
    walk_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      walk_cycles++;
      check("tready during walk", 64'(s_axis_tready), 64'd0);
      if (walk_cycles > 4 * DIR_ROWS + 4 * NUM_BOOKS + 16) begin
        $fatal(1, "FAIL gob_ingress_tb: init walk did not finish");
      end
    end
    repeat (3) begin
      @(negedge clk);
      check("tready before init_done_all", 64'(s_axis_tready), 64'd0);
    end
    init_done_all = 1'b1;
    feeding       = 1'b0;
    $display("gob_ingress_tb: walk took %0d cycles", walk_cycles);

    // Untracked before any mapping
    traffic_phase("unmapped directory", PHASE_BEATS / 4, 1'b0);

    // Map a few locates and books
    $display("gob_ingress_tb: program directory and bases");
    for (int unsigned locate = 0; locate < locate_span; locate++) begin
      entry.valid = (locate % 3) != 0;
      entry.book  = 9'(locate % TEST_BOOKS);
      dir_write_check(locate, entry);
    end
    if (DIR_LOCATES < 65536) begin
      check("beyond directory stays untracked", 64'(dir_at(DIR_LOCATES, cycle).valid), 64'd0);
    end
    for (int unsigned book_index = 0; book_index < TEST_BOOKS; book_index++) begin
      logic        [PRICE_W-1:0] rdata;
      int unsigned               waited;
      case (book_index)
        1:       base_access(1'b1, book_index, 32'h8000_0010, rdata, waited);
        2:       base_access(1'b1, book_index, -(WIN_TICKS / 2), rdata, waited);
        3:       base_access(1'b1, book_index, 32'h7FFF_FFFF - WIN_TICKS / 2, rdata, waited);
        default: base_access(1'b1, book_index, $urandom, rdata, waited);
      endcase
    end

    traffic_phase("full load", PHASE_BEATS, 1'b0);

    accept_percent = 80;
    replay_percent = 30;
    traffic_phase("gaps in the issue plan with replays", PHASE_BEATS, 1'b1);

    accept_percent = 100;
    replay_percent = 0;
    traffic_phase("registers changed under full load", PHASE_BEATS, 1'b1);

    // Keep every beat in one sub-bank so the second port is refused
    locate_span   = 8;
    locate_high   = 0;
    offer_percent = 100;
    traffic_phase("one sub-bank under full load", PHASE_BEATS, 1'b0);

    // Fill every slot that the input leaves with a replay in the same sub-bank
    accept_percent = 50;
    replay_percent = 100;
    traffic_phase("one sub-bank, replays in every free slot", PHASE_BEATS, 1'b0);
    accept_percent  = 100;
    replay_percent  = 0;
    locate_span     = 2;
    locate_high     = 1;
    replace_percent = 0;
    traffic_phase("two tracked locates, every cycle", PHASE_BEATS, 1'b0);
    offer_percent   = 95;
    replace_percent = 10;
    if (DIR_LOCATES < 65536) begin
      locate_span = DIR_LOCATES;
      locate_high = DIR_LOCATES / 2;
      traffic_phase("locates beyond the directory", PHASE_BEATS / 4, 1'b1);
    end

    // Reset under traffic
    $display("gob_ingress_tb: reset under traffic");
    locate_span = 64;
    locate_high = 0;
    feeding     = 1'b1;
    repeat (50) @(negedge clk);
    rst_n         = 1'b0;
    init_done_all = 1'b0;
    repeat (2) @(negedge clk);
    check("tready in reset under traffic", 64'(s_axis_tready), 64'd0);
    dir_history.delete();
    base_history.delete();
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    init_done_all = 1'b1;
    traffic_phase("after reset", PHASE_BEATS / 4, 1'b0);

    $display(
        "gob_ingress_tb: %0d slots checked at S3 (%0d tracked, %0d gaps, %0d replays, %0d of them remapped), %0d at S5 (%0d in range)",
        checked_s3, tracked_s3, gaps_s3, replayed_s3, replay_remapped, checked_s5, price_ok_s5);
    $display("gob_ingress_tb: %0d beats held back for register reads", held_back);
    if (checked_s3 == 0 || tracked_s3 == 0 || gaps_s3 == 0 || replayed_s3 == 0 || price_ok_s5 == 0
        || replay_remapped == 0 || held_back == 0) begin
      errors++;
      $error("traffic did not reach every case");
    end
    if (errors == 0) begin
      $display("PASS gob_ingress_tb (%0d cycles)", cycle);
    end else begin
      $display("FAIL gob_ingress_tb: %0d errors", errors);
      $fatal(1, "FAIL gob_ingress_tb");
    end
    $finish;
  end

endmodule
