// Order table unit testbench

module tb_ordtab;
  import gob_pkg::*;
  import ordtab_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam int unsigned UNTRACKED_BASE = 16'hF000;
  localparam int unsigned FILL_STOP_PCT = 95;
  localparam int unsigned TARGET_LOAD_PCT = 85;
  localparam int unsigned MAX_ERRORS = 20;

  // Longest sweep pass under traffic. The lanes read every bank at once, a row a cycle, but the
  // engine has the second ports first and holds them for long stretches while the table fills,
  // so the limit leaves room for that. The formal size is left out, where the engine is nearly
  // always busy.
  localparam int unsigned PASS_LIMIT = 6 * ORD_ROWS + 4 * STASH_ENTRIES + 256;

  // ID choice of a fill
  localparam int unsigned ID_RANDOM = 0;
  localparam int unsigned ID_SEQUENTIAL = 1;
  localparam int unsigned ID_SHARED = 2;

  // Books that share order ID 1 in the shared-ID case
  localparam int unsigned SHARED_BOOKS = 41;

  typedef struct {
    bit         idle;
    gob_event_t evt;
  } stim_t;

  logic clk;
  logic rst_n;
  logic init_done;

  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_bookst_if bookst_bus ();
  gob_ord_if ord_bus ();
  gob_stat_if stat_bus ();

  gob_ordtab u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.ordtab),
      .ord      (ord_bus.ordtab),
      .stat     (stat_bus.ordtab),
      .init_done(init_done)
  );

  ordtab_ref                     model;

  gob_slot_t                     issue_q;
  gob_slot_t                     stage_q          [ 2:STAGES];
  stim_t                         stim_q           [        $];
  bit                            repl_pending;
  gob_event_t                    repl_evt;
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   slots_checked;
  int unsigned                   full_rejects;
  int unsigned                   kicks;
  int                            first_full_load;
  int                            lowest_full_load;
  int unsigned                   max_stash;
  int unsigned                   seq_next;
  bit                            track_full_load;
  logic            [EPOCH_W-1:0] book_epoch       [NUM_BOOKS];
  longint unsigned               id_next;

  // Next per-book order ID of the shared-ID fill, so that every ID is live in many books
  longint unsigned               book_next_id     [NUM_BOOKS];

  // Kicks seen on the table and stash writes, the kicks the counter showed, sweep passes and
  // stale entries dropped by the engine
  int unsigned                   kicks_seen;
  int unsigned                   kicks_last_cycle;
  int unsigned                   kick_mismatches;
  int unsigned                   sweep_passes;
  int unsigned                   engine_drops;
  int unsigned                   pass_start;
  bit                            pass_held;
  int unsigned                   longest_pass;

  // Stale entries found by a scan of the banks and the stash
  event                          scan_request;
  int unsigned                   stale_in_bank    [ORD_BANKS];

  // Placement of ADDs and moves, checked against the banks as the testbench reads them. A slot
  // written in the last RECENT_CYCLES cycles may be neither taken nor displaced by an ADD.
  localparam int unsigned RECENT_CYCLES = 4;
  logic           [ORD_ROW_AW-1:0] add_rows     [ORD_BANKS];
  gob_ord_entry_t                  add_old      [ORD_BANKS]    [ORD_WAYS];
  gob_ord_entry_t                  write_lane   [ORD_BANKS];
  logic           [ORD_ROW_AW-1:0] write_rows   [ORD_BANKS];
  longint                          write_cycle  [ORD_BANKS]    [ORD_ROWS] [ORD_WAYS];
  longint                          place_cycle;
  int unsigned                     adds_free;
  int unsigned                     adds_kicked;
  int unsigned                     adds_stashed;
  int unsigned                     full_checked;
  int unsigned                     place_errors;
  int unsigned                     find_scans;
  int unsigned                     engine_moves;
  event                            find_request;
  gob_ord_entry_t                  live_in_bank [ORD_BANKS]    [       $];

  // Each book has its own locate, drawn at random below the untracked ones
  logic           [  LOCATE_W-1:0] book_locate  [NUM_BOOKS];
  int unsigned                     locate_book  [int unsigned];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Book of a locate, one locate per book and a few untracked ones
  function automatic bit locate_tracked(logic [LOCATE_W-1:0] locate);
    return locate_book.exists(int'(locate));
  endfunction

  function automatic logic [BOOK_W-1:0] locate_to_book(logic [LOCATE_W-1:0] locate);
    return locate_book.exists(int'(locate)) ? BOOK_W'(locate_book[int'(locate)]) : '0;
  endfunction

  task automatic draw_locates();
    locate_book.delete();
    for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
      int unsigned locate;
      do begin
        locate = $urandom_range(UNTRACKED_BASE - 1);
      end while (locate_book.exists(
          locate
      ));
      book_locate[book]   = LOCATE_W'(locate);
      locate_book[locate] = book;
    end
  endtask

  function automatic int book_base(int unsigned book);
    return 10_000 + 1_000 * int'(book);
  endfunction

  function automatic bit same_order(gob_slot_t young, gob_slot_t old);
    return young.valid && young.tracked && (young.kind == SLOT_EVENT)
        && old.valid && old.tracked && (old.kind == SLOT_EVENT)
        && (young.book == old.book) && (young.evt.order_id == old.evt.order_id);
  endfunction

  // Harness in place of the hazard unit and ingress
  assign pipe.s[1] = issue_q;
  for (genvar n = 2; n <= STAGES; n++) begin : g_stage
    assign pipe.s[n] = stage_q[n];
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      pipe.ord_fwd_sel[k] = same_order(stage_q[4], stage_q[5+k]);
    end
  end
  assign pipe.lvl_fwd_sel = '0;
  assign pipe.side_older  = '0;

  always_comb begin
    logic [OFFSET_W-1:0] offset;
    int                  base;
    book_bus.tracked  = locate_tracked(stage_q[3].evt.locate);
    book_bus.book     = locate_to_book(stage_q[3].evt.locate);
    book_bus.gap      = 1'b0;
    base              = book_base(stage_q[5].book);
    book_bus.base     = PRICE_W'(base);
    book_bus.price_ok = ordtab_ref::in_window(int'(stage_q[5].evt.price), base, offset);
    book_bus.offset   = offset;
  end

  assign bookst_bus.epoch_s3 = book_epoch[book_bus.book];
  for (genvar lookup = 0; lookup < ORD_SWEEP_LOOKUPS; lookup++) begin : g_sweep_epoch
    assign bookst_bus.sweep_epoch[lookup] = book_epoch[bookst_bus.sweep_book[lookup]];
  end
  assign bookst_bus.state_s12         = ST_LIVE;
  assign bookst_bus.state_changed_s12 = 1'b0;

  // Issue one slot a cycle, a REPLACE takes two
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_q      <= '0;
      repl_pending <= 1'b0;
    end else begin
      gob_slot_t next;
      next = '0;
      if (repl_pending) begin
        next.valid = 1'b1;
        next.kind  = SLOT_REPLACE_ADD;
        next.evt   = repl_evt;
        repl_pending <= 1'b0;
      end else if (init_done && (stim_q.size() > 0)) begin
        stim_t stim;
        stim = stim_q.pop_front();
        if (!stim.idle) begin
          next.valid = 1'b1;
          next.kind  = SLOT_EVENT;
          next.evt   = stim.evt;
          if (stim.evt.etype == EV_REPLACE) begin
            repl_pending <= 1'b1;
            repl_evt     <= stim.evt;
          end
        end
      end
      issue_q <= next;
    end
  end

  // Stage registers with the book and order results captured
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 2; n <= STAGES; n++) begin
        stage_q[n] <= '0;
      end
    end else begin
      gob_slot_t s4;
      gob_slot_t s6;
      s4           = stage_q[3];
      s4.tracked   = book_bus.tracked;
      s4.book      = book_bus.book;
      s4.epoch     = bookst_bus.epoch_s3;
      s6           = stage_q[5];
      s6.exc       = ord_bus.exc;
      s6.ord_hit   = ord_bus.ord_hit;
      s6.ord_loc   = ord_bus.ord_loc;
      s6.repl_ok   = ord_bus.repl_ok;
      s6.lvl_valid = ord_bus.lvl_valid;
      s6.side      = ord_bus.side;
      s6.offset    = ord_bus.offset;
      s6.lvl_add   = ord_bus.lvl_add;
      s6.lvl_qty   = ord_bus.lvl_qty;
      s6.lvl_cnt   = ord_bus.lvl_cnt;
      stage_q[2] <= issue_q;
      stage_q[3] <= stage_q[2];
      stage_q[4] <= s4;
      stage_q[5] <= stage_q[4];
      stage_q[6] <= s6;
      for (int n = 7; n <= STAGES; n++) begin
        stage_q[n] <= stage_q[n-1];
      end
    end
  end

  // Check every slot at S6 against the model
  task automatic fail(string what, gob_slot_t s);
    errors++;
    $error("cycle %0d: %s (type %0d book %0d id %h qty %0d price %0d kind %0d)", cycle, what,
           s.evt.etype, s.book, s.evt.order_id, s.evt.qty, $signed(s.evt.price), s.kind);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: tb_ordtab stopped after %0d errors", errors);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && stage_q[6].valid) begin
      gob_slot_t   s;
      ref_result_t res;
      s = stage_q[6];
      slots_checked++;
      if (!s.tracked || !((s.kind == SLOT_EVENT) || (s.kind == SLOT_REPLACE_ADD))) begin
        if ((s.exc != EXC_NONE) || s.lvl_valid) begin
          fail("untracked slot got a result", s);
        end
      end else begin
        res = model.apply(s.kind == SLOT_REPLACE_ADD, s.book, s.evt, book_base(s.book));
        if (res.full_ok && (s.exc == EXC_TABLE_FULL)) begin
          model.undo_add(s.book, s.evt.order_id);
          full_rejects++;
          if (first_full_load < 0) begin
            first_full_load = model.live_count();
          end
          if (track_full_load
              && ((lowest_full_load < 0) || (model.live_count() < lowest_full_load))) begin
            lowest_full_load = model.live_count();
          end
          res.exc       = EXC_TABLE_FULL;
          res.lvl_valid = 0;
        end
        if (s.exc != res.exc) begin
          fail($sformatf("exc %0d, expected %0d", s.exc, res.exc), s);
        end else if (s.lvl_valid != res.lvl_valid) begin
          fail($sformatf("lvl_valid %0d, expected %0d", s.lvl_valid, res.lvl_valid), s);
        end else if (res.lvl_valid && ((s.side != res.side) || (s.offset != res.offset)
                     || (s.lvl_add != res.lvl_add) || (s.lvl_qty != res.lvl_qty)
                     || (s.lvl_cnt != res.lvl_cnt))) begin
          fail($sformatf(
               "level op side %0d offset %0d add %0d qty %0d cnt %0d, expected %0d %0d %0d %0d %0d",
               s.side,
               s.offset,
               s.lvl_add,
               s.lvl_qty,
               s.lvl_cnt,
               res.side,
               res.offset,
               res.lvl_add,
               res.lvl_qty,
               res.lvl_cnt
               ), s);
        end else if ((s.kind == SLOT_EVENT) && (s.evt.etype == EV_REPLACE)
                     && (s.repl_ok != res.repl_ok)) begin
          fail($sformatf("repl_ok %0d, expected %0d", s.repl_ok, res.repl_ok), s);
        end
      end
    end
  end

  // Count kicks independently: a write that replaces a valid bank entry while that same entry
  // is written into the stash in the same cycle
  gob_ord_entry_t bank_old[ORD_BANKS][ORD_WAYS];

  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_peek
    always_comb begin
      for (int way = 0; way < ORD_WAYS; way++) begin
        bank_old[b][way] = u_dut.g_bank[b].u_ram.g_flops.mem[u_dut.bank_waddr[b]]
                           [way*ORD_ENTRY_W +: ORD_ENTRY_W];
      end
    end

    // Stale entries of one bank, for the sweeper checks
    always @(scan_request) begin
      stale_in_bank[b] = 0;
      for (int row = 0; row < ORD_ROWS; row++) begin
        for (int way = 0; way < ORD_WAYS; way++) begin
          gob_ord_entry_t entry;
          entry = u_dut.g_bank[b].u_ram.g_flops.mem[row][way*ORD_ENTRY_W+:ORD_ENTRY_W];
          if (entry.valid && (entry.epoch != book_epoch[entry.book[BOOK_W-1:0]])) begin
            stale_in_bank[b]++;
          end
        end
      end
    end
  end

  function automatic int unsigned kicks_this_cycle();
    int unsigned count;
    count = 0;
    for (int b = 0; b < ORD_BANKS; b++) begin
      for (int way = 0; way < ORD_WAYS; way++) begin
        gob_ord_entry_t old_entry;
        gob_ord_entry_t new_entry;
        old_entry = bank_old[b][way];
        new_entry = u_dut.bank_wdata[b][way*ORD_ENTRY_W+:ORD_ENTRY_W];
        if (u_dut.bank_we[b] && u_dut.bank_wmask[b][way] && old_entry.valid
            && (new_entry != old_entry)) begin
          if (u_dut.main_stash_we && (u_dut.main_stash_entry == old_entry)) begin
            count++;
          end else begin
            for (int m = 0; m < MOTION_SLOTS; m++) begin
              if (u_dut.eng_stash_we[m] && (u_dut.eng_stash_entry[m] == old_entry)) begin
                count++;
                break;
              end
            end
          end
        end
      end
    end
    return count;
  endfunction

  // The counter shows each cycle's kicks in the cycle after
  always @(posedge clk) begin
    if (!rst_n) begin
      kicks_last_cycle = 0;
    end else begin
      if (int'(stat_bus.kick) != kicks_last_cycle) begin
        kick_mismatches++;
        errors++;
        $error("cycle %0d: kick count %0d, %0d kicks seen in the cycle before", cycle,
               stat_bus.kick, kicks_last_cycle);
      end
      kicks_last_cycle = kicks_this_cycle();
      kicks_seen += kicks_last_cycle;
    end
  end

  // Candidate rows of the slot in S5 and of each bank write. The specification does not give
  // the order-table hash, so the candidate rows come from the hash module itself.
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_place
    gob_ordtab_hash #(
        .BANK(b)
    ) u_add_hash (
        .locate  (stage_q[5].evt.locate),
        .order_id(stage_q[5].evt.order_id),
        .row     (add_rows[b])
    );

    gob_ordtab_hash #(
        .BANK(b)
    ) u_write_hash (
        .locate  (book_locate[write_lane[b].book[BOOK_W-1:0]]),
        .order_id(write_lane[b].order_id),
        .row     (write_rows[b])
    );

    always_comb begin
      write_lane[b] = '0;
      for (int way = 0; way < ORD_WAYS; way++) begin
        add_old[b][way] = u_dut.g_bank[b].u_ram.g_flops.mem[add_rows[b]]
                          [way*ORD_ENTRY_W +: ORD_ENTRY_W];
        if (u_dut.bank_wmask[b][way]) begin
          write_lane[b] = u_dut.bank_wdata[b][way*ORD_ENTRY_W+:ORD_ENTRY_W];
        end
      end
    end

    // Collect the live entries of one bank
    always @(find_request) begin
      live_in_bank[b].delete();
      for (int row = 0; row < ORD_ROWS; row++) begin
        for (int way = 0; way < ORD_WAYS; way++) begin
          gob_ord_entry_t entry;
          entry = u_dut.g_bank[b].u_ram.g_flops.mem[row][way*ORD_ENTRY_W+:ORD_ENTRY_W];
          if (entry_live(entry)) begin
            live_in_bank[b].push_back(entry);
          end
        end
      end
    end
  end

  function automatic bit entry_live(gob_ord_entry_t entry);
    return entry.valid && (entry.epoch == book_epoch[entry.book[BOOK_W-1:0]]);
  endfunction

  function automatic bit same_key(gob_ord_entry_t a, gob_ord_entry_t b);
    return (a.book == b.book) && (a.order_id == b.order_id);
  endfunction

  function automatic bit moved_to_stash(gob_ord_entry_t entry);
    if (u_dut.main_stash_we && (u_dut.main_stash_entry == entry)) begin
      return 1;
    end
    for (int m = 0; m < MOTION_SLOTS; m++) begin
      if (u_dut.eng_stash_we[m] && (u_dut.eng_stash_entry[m] == entry)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic place_fail(string what, gob_slot_t s);
    place_errors++;
    fail($sformatf("placement: %s", what), s);
  endtask

  // Check where the ADD in S5 goes. An entry of another book is taken whatever its epoch,
  // and one of the ADD's own book counts as free when its epoch is old.
  task automatic check_add();
    gob_slot_t      s;
    gob_ord_entry_t added;
    bit             free_slot   [ORD_BANKS][ORD_WAYS];
    bit             recent      [ORD_BANKS][ORD_WAYS];
    int             claimable;
    int             placed_bank;
    int             placed_way;
    bit             kicked;
    s         = stage_q[5];
    kicked    = 0;
    claimable = -1;
    if (!(s.valid && s.tracked && (s.kind == SLOT_EVENT) && (s.evt.etype == EV_ADD)
          && ((ord_bus.exc == EXC_NONE) || (ord_bus.exc == EXC_TABLE_FULL)))) begin
      if (u_dut.main_stash_we && !(s.valid && s.tracked && (s.kind == SLOT_EVENT)
          && (u_dut.main_stash_entry.book == 9'(s.book))
          && (u_dut.main_stash_entry.order_id == s.evt.order_id))) begin
        place_fail("stash write of an entry that is not the slot's own", s);
      end
      return;
    end

    // Find the free slots that nothing wrote in the last cycles
    for (int b = 0; b < ORD_BANKS; b++) begin
      for (int way = 0; way < ORD_WAYS; way++) begin
        gob_ord_entry_t entry;
        entry = add_old[b][way];
        free_slot[b][way] = !entry.valid
                         || ((entry.book == 9'(s.book)) && (entry.epoch != s.epoch));
        recent[b][way] = write_cycle[b][add_rows[b]][way] >= place_cycle - RECENT_CYCLES;
        if (free_slot[b][way] && !recent[b][way] && (claimable < 0)) begin
          claimable = b * ORD_WAYS + way;
        end
      end
    end

    if (ord_bus.exc == EXC_TABLE_FULL) begin
      full_checked++;
      if (claimable >= 0) begin
        place_fail($sformatf(
                   "TABLE_FULL while bank %0d row %0d way %0d is free",
                   claimable / ORD_WAYS,
                   add_rows[claimable/ORD_WAYS],
                   claimable % ORD_WAYS
                   ), s);
      end
      return;
    end

    // Find where the new entry is written
    added          = '0;
    added.valid    = 1'b1;
    added.epoch    = s.epoch;
    added.book     = 9'(s.book);
    added.side     = s.evt.side;
    added.price    = s.evt.price;
    added.qty      = s.evt.qty;
    added.order_id = s.evt.order_id;
    placed_bank    = -1;
    placed_way     = -1;
    for (int b = 0; b < ORD_BANKS; b++) begin
      for (int way = 0; way < ORD_WAYS; way++) begin
        if (u_dut.bank_we[b] && u_dut.bank_wmask[b][way]
            && (u_dut.bank_wdata[b][way*ORD_ENTRY_W +: ORD_ENTRY_W] == added)) begin
          placed_bank = b;
          placed_way  = way;
        end
      end
    end

    if (placed_bank >= 0) begin
      gob_ord_entry_t displaced;
      displaced = add_old[placed_bank][placed_way];
      if (u_dut.bank_waddr[placed_bank] != add_rows[placed_bank]) begin
        place_fail($sformatf(
                   "ADD written to row %0d of bank %0d, its candidate row is %0d",
                   u_dut.bank_waddr[placed_bank],
                   placed_bank,
                   add_rows[placed_bank]
                   ), s);
      end else if (recent[placed_bank][placed_way]) begin
        place_fail($sformatf(
                   "ADD took bank %0d row %0d way %0d, written %0d cycles before",
                   placed_bank,
                   add_rows[placed_bank],
                   placed_way,
                   place_cycle - write_cycle[placed_bank][add_rows[placed_bank]][placed_way]
                   ), s);
      end else if (free_slot[placed_bank][placed_way]) begin
        adds_free++;
      end else begin
        adds_kicked++;
        kicked = 1;
        if (claimable >= 0) begin
          place_fail($sformatf(
                     "ADD displaced an entry while bank %0d way %0d is free",
                     claimable / ORD_WAYS,
                     claimable % ORD_WAYS
                     ), s);
        end
        if (!(u_dut.main_stash_we && (u_dut.main_stash_entry == displaced))) begin
          place_fail($sformatf(
                     "stash got %s, not the displaced entry (book %0d id %h)",
                     u_dut.main_stash_we ? "another entry" : "nothing",
                     displaced.book,
                     displaced.order_id
                     ), s);
        end
      end
    end else if (u_dut.main_stash_we && (u_dut.main_stash_entry == added)) begin
      adds_stashed++;
      if (claimable >= 0) begin
        place_fail($sformatf(
                   "ADD went to the stash while bank %0d row %0d way %0d is free",
                   claimable / ORD_WAYS,
                   add_rows[claimable/ORD_WAYS],
                   claimable % ORD_WAYS
                   ), s);
      end
    end else begin
      place_fail("accepted ADD written nowhere", s);
    end

    if (u_dut.main_stash_we && !kicked && (u_dut.main_stash_entry != added)) begin
      place_fail("stash write of an entry that the ADD did not displace", s);
    end
  endtask

  // Every valid entry a bank write places must sit in its candidate row, and a live entry may
  // leave its slot only for the stash
  task automatic check_bank_writes();
    for (int b = 0; b < ORD_BANKS; b++) begin
      if (u_dut.bank_we[b]) begin
        if (write_lane[b].valid && (u_dut.bank_waddr[b] != write_rows[b])) begin
          place_fail($sformatf(
                     "book %0d id %h written to row %0d of bank %0d, not row %0d",
                     write_lane[b].book,
                     write_lane[b].order_id,
                     u_dut.bank_waddr[b],
                     b,
                     write_rows[b]
                     ), stage_q[5]);
        end
        for (int way = 0; way < ORD_WAYS; way++) begin
          gob_ord_entry_t old_entry;
          gob_ord_entry_t new_entry;
          old_entry = bank_old[b][way];
          new_entry = u_dut.bank_wdata[b][way*ORD_ENTRY_W+:ORD_ENTRY_W];
          if (u_dut.bank_wmask[b][way] && entry_live(
                  old_entry
              ) && !same_key(
                  old_entry, new_entry
              ) && !moved_to_stash(
                  old_entry
              )) begin
            place_fail($sformatf(
                       "live entry book %0d id %h overwritten in bank %0d row %0d",
                       old_entry.book,
                       old_entry.order_id,
                       b,
                       u_dut.bank_waddr[b]
                       ), stage_q[5]);
          end
        end
      end
    end
  endtask

  // The engine never moves an entry, or displaces one, whose low order ID bits match an event
  // slot in S2 to S5
  task automatic check_engine_moves();
    for (int b = 0; b < ORD_BANKS; b++) begin
      if (u_dut.bank_we[b] && u_dut.eng_we[b]
          && !(u_dut.main_ram_we && (u_dut.main_bank == ORD_BANK_W'(b)))) begin
        gob_ord_entry_t displaced;
        displaced = bank_old[b][0];
        for (int way = 0; way < ORD_WAYS; way++) begin
          if (u_dut.bank_wmask[b][way]) begin
            displaced = bank_old[b][way];
          end
        end
        engine_moves++;
        for (int n = 2; n <= 5; n++) begin
          gob_slot_t s;
          s = stage_q[n];
          if (s.valid && (s.kind == SLOT_EVENT)
              && ((s.evt.order_id[15:0] == write_lane[b].order_id[15:0])
                  || (displaced.valid && (s.evt.order_id[15:0] == displaced.order_id[15:0]))))
          begin
            place_fail($sformatf(
                       "engine moved book %0d id %h in bank %0d with a slot in S%0d",
                       write_lane[b].book,
                       write_lane[b].order_id,
                       b,
                       n
                       ), s);
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      place_cycle = 0;
      foreach (write_cycle[b, row, way]) begin
        write_cycle[b][row][way] = -longint'(RECENT_CYCLES) - 1;
      end
    end else begin
      place_cycle++;
      if (init_done) begin
        check_add();
        check_bank_writes();
        check_engine_moves();
      end
      for (int b = 0; b < ORD_BANKS; b++) begin
        for (int way = 0; way < ORD_WAYS; way++) begin
          if (u_dut.bank_we[b] && u_dut.bank_wmask[b][way]) begin
            write_cycle[b][u_dut.bank_waddr[b]][way] = place_cycle;
          end
        end
      end
    end
  end

  // Every live order must be held exactly once in the banks or the stash, and a lookup of each
  // must find it
  task automatic check_findable(string label);
    int unsigned    copies  [ref_key_t];
    gob_ord_entry_t found   [        $];
    int unsigned    missing;
    int unsigned    extra;
    ref_key_t       keys    [        $];
    drain();
    for (int idx = 0; idx < STASH_ENTRIES; idx++) begin
      if (u_dut.u_stash.view_valid[idx] && entry_live(u_dut.u_stash.view_entry[idx])) begin
        found.push_back(u_dut.u_stash.view_entry[idx]);
      end
    end
    ->find_request;
    @(negedge clk);
    foreach (live_in_bank[b]) begin
      found = {found, live_in_bank[b]};
    end
    find_scans++;
    missing = 0;
    extra   = 0;
    foreach (found[k]) begin
      ref_key_t key;
      key = model.key_of(int'(found[k].book), found[k].order_id);
      copies[key] = copies.exists(key) ? copies[key] + 1 : 1;
      if (!model.orders.exists(
              key
          ) || (model.orders[key].qty != found[k].qty) || (model.orders[key].side != found[k].side)
              || (model.orders[key].price != int'(found[k].price))) begin
        extra++;
      end
    end
    foreach (model.keys[k]) begin
      if (!copies.exists(model.keys[k]) || (copies[model.keys[k]] != 1)) begin
        missing++;
      end
    end
    $display("[%0d] find %s: %0d live orders, %0d held, %0d missing or doubled, %0d unknown",
             cycle, label, model.live_count(), found.size(), missing, extra);
    if ((missing != 0) || (extra != 0)) begin
      errors++;
      place_errors++;
      $error("find %s: %0d orders missing or doubled, %0d entries unknown to the model", label,
             missing, extra);
    end

    // Look up every live order with a zero cancel, which leaves it as it is
    keys = model.keys;
    foreach (keys[k]) begin
      op(EV_CANCEL, key_book(keys[k]), key_id(keys[k]), 0);
    end
    drain();
  endtask

  // Sweep passes, the longest one that the sweeper ran through, and engine drops
  always @(posedge clk) begin
    if (!rst_n || !u_dut.u_sweep.enable) begin
      pass_held = 1'b1;
    end
    if (rst_n && bookst_bus.sweep_pass) begin
      sweep_passes++;
      if (!pass_held && cycle - pass_start > longest_pass) longest_pass = cycle - pass_start;
      pass_start = cycle;
      pass_held  = 1'b0;
    end
    if (rst_n) begin
      engine_drops += $countones(u_dut.u_engine.drop);
    end
  end

  // Counters and watchdog
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      kicks += int'(stat_bus.kick);
    end
    if (rst_n && (int'(stat_bus.stash_used) > max_stash)) begin
      max_stash = stat_bus.stash_used;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: tb_ordtab watchdog at cycle %0d", cycle);
    end
  end

  // Stimulus helpers; a target below NUM_BOOKS is a book, any other an untracked locate
  function automatic gob_event_t make_event(gob_etype_e etype, int unsigned target, bit side,
                                            longint unsigned order_id, int price, int unsigned qty);
    gob_event_t evt;
    evt           = '0;
    evt.etype     = etype;
    evt.locate    = (target < NUM_BOOKS) ? book_locate[target] : LOCATE_W'(target);
    evt.side      = side;
    evt.order_id  = order_id;
    evt.price     = PRICE_W'(price);
    evt.qty       = qty;
    evt.seq       = seq_next;
    evt.timestamp = 64'(cycle);
    seq_next++;
    return evt;
  endfunction

  task automatic send(gob_event_t evt);
    while (stim_q.size() >= 2) begin
      @(negedge clk);
    end
    stim_q.push_back('{idle: 0, evt: evt});
  endtask

  task automatic idle(int unsigned count);
    repeat (count) begin
      while (stim_q.size() >= 2) begin
        @(negedge clk);
      end
      stim_q.push_back('{idle: 1, evt: '0});
    end
  endtask

  task automatic drain();
    while (stim_q.size() > 0) begin
      @(negedge clk);
    end
    repeat (STAGES + 4) @(negedge clk);
  endtask

  task automatic add(int unsigned book, bit side, longint unsigned id, int tick, int unsigned qty);
    send(make_event(EV_ADD, book, side, id, book_base(book) + tick, qty));
  endtask

  task automatic op(gob_etype_e etype, int unsigned book, longint unsigned id, int unsigned qty);
    send(make_event(etype, book, 1'b0, id, 0, qty));
  endtask

  task automatic replace(int unsigned book, longint unsigned id, int tick, int unsigned qty);
    send(make_event(EV_REPLACE, book, 1'b1, id, book_base(book) + tick, qty));
  endtask

  function automatic int unsigned key_book(ref_key_t key);
    return int'(key[72:64]);
  endfunction

  function automatic longint unsigned key_id(ref_key_t key);
    return key[63:0];
  endfunction

  function automatic longint unsigned random_id();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int random_tick();
    return $urandom_range(WIN_TICKS - 1);
  endfunction

  // Directed sequences on one order
  task automatic directed();
    longint unsigned id;
    $display("[%0d] directed: one order back to back", cycle);
    id = 64'h0000_1234_5678_9ABC;
    add(3, 1'b0, id, 10, 100);
    op(EV_CANCEL, 3, id, 30);
    op(EV_EXECUTE, 3, id, 20);
    replace(3, id, 15, 70);
    op(EV_CANCEL, 3, id, 5);
    op(EV_DELETE, 3, id, 0);
    drain();

    $display("[%0d] directed: every forwarding distance", cycle);
    for (int unsigned gap = 0; gap <= 6; gap++) begin
      add(3, 1'b1, id, 20, 50);
      idle(gap);
      op(EV_CANCEL, 3, id, 1);
      idle(gap);
      op(EV_EXECUTE, 3, id, 2);
      idle(gap);
      replace(3, id, 21, 40);
      idle(gap);
      op(EV_CANCEL, 3, id, 3);
      idle(gap);
      op(EV_EXECUTE, 3, id, 37);
      idle(gap);
      op(EV_CANCEL, 3, id, 1);
      idle(gap);
    end
    drain();

    $display("[%0d] directed: duplicates, unknown IDs and bad quantities", cycle);
    add(5, 1'b0, id, 1, 10);
    add(5, 1'b0, id, 2, 10);
    op(EV_DELETE, 5, id + 1, 0);
    op(EV_CANCEL, 5, id, 11);
    op(EV_CANCEL, 5, id, 0);
    op(EV_EXECUTE, 5, id, 0);
    op(EV_EXECUTE, 5, id, 10);
    op(EV_CANCEL, 5, id, 1);
    replace(5, id, 3, 5);
    send(make_event(EV_ADD, 5, 1'b0, id, book_base(5) + 4, 0));
    send(make_event(EV_ADD, 5, 1'b0, id, book_base(5) - 1, 5));
    send(make_event(EV_ADD, 5, 1'b0, id, book_base(5) + int'(WIN_TICKS), 5));
    add(5, 1'b0, id, 4, 9);
    replace(5, id, int'(WIN_TICKS) + 3, 5);
    replace(5, id, 7, 0);
    replace(5, id, -2, 6);
    op(EV_DELETE, 5, id, 0);
    op(EV_DELETE, 5, id, 0);
    drain();

    $display("[%0d] directed: bad types, CLEAR, LIVE and untracked locates", cycle);
    for (int unsigned etype = 0; etype < 16; etype++) begin
      if ((etype == 0) || (etype > 7) || (etype == EV_CLEAR) || (etype == EV_LIVE)) begin
        gob_event_t evt;
        evt       = make_event(EV_ADD, 2, 1'b0, id, book_base(2), 1);
        evt.etype = 4'(etype);
        send(evt);
      end
    end
    add(UNTRACKED_BASE, 1'b0, id, 1, 1);
    op(EV_DELETE, UNTRACKED_BASE + 7, id, 0);
    op(EV_DELETE, 2, id, 0);
    drain();

    $display("[%0d] directed: one ID in several books", cycle);
    add(1, 1'b0, id, 5, 10);
    add(2, 1'b1, id, 6, 20);
    add(4, 1'b0, id, 7, 30);
    op(EV_DELETE, 1, id, 0);
    op(EV_CANCEL, 2, id, 5);
    op(EV_CANCEL, 1, id, 1);
    op(EV_DELETE, 2, id, 0);
    op(EV_EXECUTE, 4, id, 30);
    op(EV_DELETE, 4, id, 0);
    drain();

    $display("[%0d] directed: long run on one order", cycle);
    add(6, 1'b1, id, 30, 1000);
    for (int k = 0; k < 24; k++) begin
      if (k % 5 == 4) begin
        replace(6, id, 30 + k, 1000 - 10 * k);
      end else begin
        op((k % 2) ? EV_EXECUTE : EV_CANCEL, 6, id, 1);
      end
    end
    op(EV_DELETE, 6, id, 0);
    op(EV_DELETE, 6, id, 0);
    drain();
  endtask

  // Random stream at a target load, with 30% of events on the previous order
  task automatic random_mix(int unsigned events, int unsigned target_pct);
    ref_key_t    key;
    bit          have_key;
    int unsigned target;
    target   = ORD_ENTRIES * target_pct / 100;
    have_key = 0;
    $display("[%0d] random mix: %0d events at %0d%% load", cycle, events, target_pct);
    for (int unsigned n = 0; n < events; n++) begin
      int unsigned roll;
      int unsigned add_pct;
      roll    = $urandom_range(99);
      add_pct = (model.live_count() < int'(target)) ? 60 : 30;
      if (!(have_key && ($urandom_range(99) < 30))) begin
        have_key = model.pick(key);
      end
      if (!have_key || (roll < add_pct)) begin
        int unsigned sub;
        sub = $urandom_range(99);
        if (have_key && (sub < 3)) begin
          add(key_book(key), $urandom_range(1), key_id(key), random_tick(), 5);
        end else if (sub < 5) begin
          send(make_event(
               EV_ADD, $urandom_range(NUM_BOOKS - 1), 1'b0, random_id(), book_base(0) - 100, 5));
        end else begin
          key      = {9'($urandom_range(NUM_BOOKS - 1)), random_id()};
          have_key = 1;
          add(key_book(key), $urandom_range(1), key_id(key), random_tick(), $urandom_range(1, 200));
        end
      end else begin
        int unsigned book;
        longint unsigned id;
        int unsigned rest;
        book = key_book(key);
        id   = key_id(key);
        rest = model.orders.exists(key) ? model.orders[key].qty : 10;
        roll = $urandom_range(99);
        if (roll < 5) begin
          id = random_id();
        end
        roll = $urandom_range(54);
        if (roll < 25) begin
          op(EV_DELETE, book, id, 0);
        end else if (roll < 40) begin
          op(EV_CANCEL, book, id, $urandom_range(1, rest + 1));
        end else if (roll < 50) begin
          op(EV_EXECUTE, book, id, $urandom_range(1, rest));
        end else begin
          replace(book, id, ($urandom_range(99) < 3) ? -1 : random_tick(), $urandom_range(1, 200));
        end
      end
      if ($urandom_range(99) < 3) begin
        idle($urandom_range(1, 4));
      end
    end
    drain();
  endtask

  // Fill to the stop load, ADDs at the given rate, the rest change orders but remove none
  task automatic fill(string name, int unsigned add_pct, int unsigned id_mode);
    int unsigned next_mark;
    int unsigned stop;
    int unsigned rejects_at_start;
    int unsigned kicks_at_start;
    int unsigned stalled;
    int unsigned last_rejects;
    stop             = ORD_ENTRIES * FILL_STOP_PCT / 100;
    next_mark        = 5;
    rejects_at_start = full_rejects;
    kicks_at_start   = kicks;
    first_full_load  = -1;
    stalled          = 0;
    last_rejects     = full_rejects;
    $display(
        "[%0d] fill %s: ADD rate %0d%%, %s IDs, %0d entries", cycle, name, add_pct,
        (id_mode == ID_SEQUENTIAL) ? "sequential" : ((id_mode == ID_SHARED) ? "shared" : "random"),
        ORD_ENTRIES);
    $display("  load%%  orders  stash  rejects  kicks");
    while ((model.live_count() < int'(stop)) && (stalled < 4 * ORD_ENTRIES)) begin
      ref_key_t key;
      int unsigned load_pct;
      if (($urandom_range(99) < add_pct) || !model.pick(key)) begin
        longint unsigned id;
        int unsigned     book;
        book = $urandom_range(NUM_BOOKS - 1);
        if (id_mode == ID_SEQUENTIAL) begin
          id = id_next;
        end else if ((id_mode == ID_SHARED) && ($urandom_range(1) == 1)) begin
          id = book_next_id[book];
          book_next_id[book]++;
        end else begin
          id = random_id();
        end
        id_next++;
        add(book, $urandom_range(1), id, random_tick(), $urandom_range(100, 1000));
      end else begin
        int unsigned rest;
        rest = model.orders[key].qty;
        if ((rest > 1) && ($urandom_range(1) == 1)) begin
          op($urandom_range(1) ? EV_EXECUTE : EV_CANCEL, key_book(key), key_id(key), $urandom_range(
             1, rest - 1));
        end else begin
          replace(key_book(key), key_id(key), random_tick(), $urandom_range(100, 1000));
        end
      end
      stalled = (full_rejects != last_rejects) ? stalled + 1 : 0;
      last_rejects = full_rejects;
      load_pct = model.live_count() * 100 / ORD_ENTRIES;
      while (load_pct >= next_mark) begin
        $display("  %5d  %6d  %5d  %7d  %5d", next_mark, model.live_count(), stat_bus.stash_used,
                 full_rejects - rejects_at_start, kicks - kicks_at_start);
        next_mark += 5;
      end
    end
    drain();
    $display("  %5d  %6d  %5d  %7d  %5d   final", model.live_count() * 100 / ORD_ENTRIES,
             model.live_count(), stat_bus.stash_used, full_rejects - rejects_at_start,
             kicks - kicks_at_start);
    if (first_full_load < 0) begin
      $display("[%0d] fill %s: no TABLE_FULL up to %0d%% load, stash peak %0d", cycle, name,
               model.live_count() * 100 / ORD_ENTRIES, max_stash);
    end else begin
      $display("[%0d] fill %s: first TABLE_FULL at %0d orders (%0.1f%% load), %0d rejects", cycle,
               name, first_full_load, 100.0 * first_full_load / ORD_ENTRIES,
               full_rejects - rejects_at_start);
    end
    check_findable(name);
  endtask

  // Near full load, hit new orders while they sit in the stash or in motion
  task automatic stash_hammer(int unsigned rounds);
    $display("[%0d] stash hammer: %0d rounds on new orders at %0d orders", cycle, rounds,
             model.live_count());
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned id;
      int unsigned     book;
      int unsigned     gap;
      id   = random_id();
      book = $urandom_range(NUM_BOOKS - 1);
      gap  = $urandom_range(8);
      add(book, $urandom_range(1), id, random_tick(), 500);
      for (int unsigned filler = 0; filler < gap; filler++) begin
        add($urandom_range(NUM_BOOKS - 1), 1'b0, random_id(), random_tick(), 10);
      end
      op(EV_CANCEL, book, id, 3);
      if ($urandom_range(1) == 1) begin
        add($urandom_range(NUM_BOOKS - 1), 1'b1, random_id(), random_tick(), 10);
      end
      replace(book, id, random_tick(), 200);
      idle($urandom_range(3));
      op(EV_EXECUTE, book, id, 50);
      if ($urandom_range(3) == 0) begin
        op(EV_DELETE, book, id, 0);
      end
      if (model.live_count() > int'(ORD_ENTRIES * 92 / 100)) begin
        ref_key_t key;
        repeat (4) begin
          if (model.pick(key)) begin
            op(EV_DELETE, key_book(key), key_id(key), 0);
          end
        end
      end
    end
    check_findable("stash hammer");
  endtask

  // Delete every live order, then the stash must drain
  task automatic empty_table();
    ref_key_t keys[$];
    keys = model.keys;
    $display("[%0d] empty: deleting %0d orders", cycle, keys.size());
    foreach (keys[k]) begin
      op(EV_DELETE, key_book(keys[k]), key_id(keys[k]), 0);
    end
    drain();
    repeat (200) @(negedge clk);
    if (model.live_count() != 0) begin
      errors++;
      $error("empty: model still holds %0d orders", model.live_count());
    end
    if (stat_bus.stash_used != 0) begin
      errors++;
      $error("empty: stash still holds %0d entries", stat_bus.stash_used);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stim_q.delete();
    repeat (4) @(negedge clk);
    model.clear();
    foreach (book_epoch[b]) begin
      book_epoch[b] = '0;
    end
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    $display("[%0d] init walk done", cycle);
  endtask

  // Start a new epoch of a book with none of its events in flight
  task automatic new_epoch(int unsigned book);
    drain();
    book_epoch[book] = book_epoch[book] + 1'b1;
    model.clear_book(book);
    $display("[%0d] epoch: book %0d now at epoch %0d", cycle, book, book_epoch[book]);
  endtask

  // Stale entries match nothing and their slots are free to their own book
  task automatic epoch_test();
    ref_key_t old_keys[$];
    $display("[%0d] epoch: stale entries after a book moves on", cycle);
    random_mix(3000, 60);
    foreach (model.keys[k]) begin
      if (key_book(model.keys[k]) == 2) begin
        old_keys.push_back(model.keys[k]);
      end
    end
    new_epoch(2);
    foreach (old_keys[k]) begin
      op(EV_CANCEL, 2, key_id(old_keys[k]), 1);
      add(2, 1'b1, key_id(old_keys[k]), random_tick(), 20);
      op(EV_EXECUTE, 2, key_id(old_keys[k]), 5);
    end
    random_mix(3000, 60);
    for (int unsigned round = 0; round < 3; round++) begin
      new_epoch(round);
      random_mix(1500, 60);
    end
    empty_table();

    // Every book moves on with the table nearly full, and the sweeper must free it all
    fill("before sweep", 100, ID_RANDOM);
    for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
      new_epoch(book);
    end
    // Reuse stale slots, first with the sweeper held so that the engine meets stale entries
    // in the stash, then while the sweeper runs over them
    $display("[%0d] sweep: held for 3000 slots", cycle);
    force u_dut.u_sweep.enable = 1'b0;
    random_mix(3000, 80);
    release u_dut.u_sweep.enable;
    random_mix(3000, 80);
    wait_passes(2);
    scan_stale("after two sweep passes");
    check_findable("after sweep");
    empty_table();
    track_full_load = 1;
    fill("after sweep", 100, ID_RANDOM);
    track_full_load = 0;
    empty_table();
  endtask

  // Wait for whole sweep passes, with traffic of every book meanwhile
  task automatic wait_passes(int unsigned passes);
    int unsigned target;
    target = sweep_passes + passes;
    $display("[%0d] sweep: waiting for %0d passes under traffic", cycle, passes);
    while (sweep_passes < target) begin
      random_mix(200, 70);
    end
    $display("[%0d] sweep: %0d passes done", cycle, sweep_passes);
  endtask

  // Every stale entry must be gone from the banks and the stash
  task automatic scan_stale(string label);
    int unsigned stale;
    drain();
    ->scan_request;
    @(negedge clk);
    stale = 0;
    foreach (stale_in_bank[b]) begin
      stale += stale_in_bank[b];
    end
    for (int idx = 0; idx < STASH_ENTRIES; idx++) begin
      gob_ord_entry_t entry;
      entry = u_dut.u_stash.view_entry[idx];
      if (u_dut.u_stash.view_valid[idx] && (entry.epoch != book_epoch[entry.book[BOOK_W-1:0]]))
      begin
        stale++;
      end
    end
    $display("[%0d] sweep: %s, %0d stale entries left", cycle, label, stale);
    if (stale != 0) begin
      errors++;
      $error("sweep: %0d stale entries left %s", stale, label);
    end
  endtask

  // Sixteen epoch changes of one book bring its epoch back to the value its old orders carry.
  // With a full sweep pass after the eighth, none of those orders may be found again.
  task automatic epoch_wrap_test();
    int unsigned     book;
    longint unsigned old_ids[$];
    book = 1 % NUM_BOOKS;
    $display("[%0d] epoch wrap: book %0d at epoch %0d", cycle, book, book_epoch[book]);
    random_mix(2000, 50);
    for (int n = 0; n < int'(ORD_ENTRIES / 8); n++) begin
      longint unsigned id;
      id = random_id();
      old_ids.push_back(id);
      add(book, $urandom_range(1), id, random_tick(), 40);
    end
    drain();
    repeat (8) new_epoch(book);
    wait_passes(2);
    scan_stale("eight epochs on");
    repeat (8) new_epoch(book);
    $display("[%0d] epoch wrap: book %0d back at epoch %0d, looking up %0d old orders", cycle,
             book, book_epoch[book], old_ids.size());
    foreach (old_ids[k]) begin
      op(EV_CANCEL, book, old_ids[k], 1);
    end
    foreach (old_ids[k]) begin
      add(book, 1'b0, old_ids[k], random_tick(), 15);
    end
    foreach (old_ids[k]) begin
      op(EV_DELETE, book, old_ids[k], 0);
    end
    empty_table();
  endtask

  // One order ID in many books, each book with its own locate
  task automatic shared_ids();
    int unsigned rejects_at_start;
    int unsigned books;
    books            = (NUM_BOOKS < SHARED_BOOKS) ? NUM_BOOKS : SHARED_BOOKS;
    rejects_at_start = full_rejects;
    $display("[%0d] shared IDs: order ID 1 in %0d books on an empty table", cycle, books);
    for (int unsigned book = 0; book < books; book++) begin
      add(book, 1'b0, 64'd1, random_tick(), 10 + book);
    end
    drain();
    $display("[%0d] shared IDs: order ID 1 in the other %0d books", cycle, NUM_BOOKS - books);
    for (int unsigned book = books; book < NUM_BOOKS; book++) begin
      add(book, 1'b1, 64'd1, random_tick(), 10 + book);
    end
    drain();
    for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
      op(EV_CANCEL, book, 64'd1, 1);
    end
    drain();
    if (full_rejects != rejects_at_start) begin
      errors++;
      $error("shared IDs: %0d TABLE_FULL for order ID 1 in %0d books",
             full_rejects - rejects_at_start, NUM_BOOKS);
    end
    empty_table();

    // Half the ADDs take their book's next ID, so each ID is live in many books at once
    fill("shared", 100, ID_SHARED);
    empty_table();
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    bit          fill_only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("fill_only=%d", fill_only)) begin
      fill_only = 0;
    end
    process::self().srandom(seed);
    model           = new();
    cycle           = 0;
    errors          = 0;
    slots_checked   = 0;
    full_rejects    = 0;
    kicks           = 0;
    kicks_seen      = 0;
    kick_mismatches = 0;
    sweep_passes    = 0;
    longest_pass    = 0;
    pass_start      = 0;
    pass_held       = 1'b1;
    engine_drops    = 0;
    adds_free       = 0;
    adds_kicked     = 0;
    adds_stashed    = 0;
    full_checked    = 0;
    place_errors    = 0;
    find_scans      = 0;
    engine_moves    = 0;
    foreach (book_next_id[b]) begin
      book_next_id[b] = 1;
    end
    max_stash        = 0;
    first_full_load  = -1;
    lowest_full_load = -1;
    track_full_load  = 1;
    foreach (book_epoch[b]) begin
      book_epoch[b] = '0;
    end
    seq_next = 0;
    id_next  = 64'h0000_0100_0000_0000;
    draw_locates();
    $display("tb_ordtab: seed %0d, %0d books, %0d entries, stash %0d", seed, NUM_BOOKS,
             ORD_ENTRIES, STASH_ENTRIES);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    $display("[%0d] init walk done", cycle);

    if (!fill_only) begin
      directed();
      random_mix(4000, 50);
      empty_table();
    end

    fill("burst", 100, ID_RANDOM);
    if (!fill_only) begin
      stash_hammer(3000);
    end
    empty_table();
    fill("sequential", 100, ID_SEQUENTIAL);
    empty_table();
    shared_ids();

    if (!fill_only) begin
      fill("mix", 40, ID_RANDOM);
      random_mix(20000, 85);
      empty_table();

      $display("[%0d] reset under traffic", cycle);
      fork
        random_mix(600, 60);
        begin
          repeat (400) @(negedge clk);
          do_reset();
        end
      join_any
      disable fork;
      do_reset();
      directed();
      random_mix(2000, 40);

      // Stale entries stay in the table without a sweeper, so the load figures stop here
      track_full_load = 0;
      epoch_test();
      epoch_wrap_test();
    end

    $display("tb_ordtab: %0d slots checked, %0d TABLE_FULL, %0d kicks, stash peak %0d",
             slots_checked, full_rejects, kicks, max_stash);
    $display("tb_ordtab: %0d kicks seen on the table, %0d counted, %0d cycles differ", kicks_seen,
             kicks, kick_mismatches);
    $display("tb_ordtab: %0d sweep passes, %0d stale entries dropped by the engine", sweep_passes,
             engine_drops);
    $display("tb_ordtab: ADDs placed %0d in a free slot, %0d by a kick, %0d in the stash",
             adds_free, adds_kicked, adds_stashed);
    $display("tb_ordtab: %0d engine writes checked against the slots in flight", engine_moves);
    $display("tb_ordtab: %0d TABLE_FULL checked, %0d find scans, %0d placement failures",
             full_checked, find_scans, place_errors);
    $display("tb_ordtab: longest sweep pass %0d cycles, limit %0d", longest_pass, PASS_LIMIT);
    if ((ORD_ENTRIES >= 1024) && (longest_pass == 0 || longest_pass > PASS_LIMIT)) begin
      errors++;
      $error("sweep pass of %0d cycles, limit %0d", longest_pass, PASS_LIMIT);
    end
    if (kicks != kicks_seen) begin
      errors++;
      $error("kick counter %0d, %0d kicks seen", kicks, kicks_seen);
    end
    if (!fill_only && (ORD_ENTRIES >= 1024) && (engine_drops == 0)) begin
      errors++;
      $error("the engine never dropped a stale entry");
    end
    // The load target holds for the table sizes that ship, not the formal one
    if ((lowest_full_load >= 0) && (ORD_ENTRIES >= 1024)) begin
      $display("tb_ordtab: lowest load at a TABLE_FULL %0d orders (%0.1f%%), target %0d%%",
               lowest_full_load, 100.0 * lowest_full_load / ORD_ENTRIES, TARGET_LOAD_PCT);
      if (lowest_full_load * 100 < int'(TARGET_LOAD_PCT * ORD_ENTRIES)) begin
        errors++;
        $error("ADD rejected below %0d%% load", TARGET_LOAD_PCT);
      end
    end
    if (errors == 0) begin
      $display("PASS: tb_ordtab");
      $finish;
    end else begin
      $fatal(1, "FAIL: tb_ordtab with %0d errors", errors);
    end
  end

endmodule
