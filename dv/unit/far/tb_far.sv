// Far store unit testbench

module tb_far;
  import gob_pkg::*;
  import far_ref_pkg::*;

  localparam int MAX_ERRORS = 20;
  localparam int PORTS = 3;
  localparam int RSP_TIMEOUT = 200;
  localparam int DELETE_HOLD = 64;
  localparam int SWEEP_CYCLES = 12 * FAR_BANKS * FAR_ROWS + 200;
  localparam int MAIN_BOOKS = (NUM_BOOKS > 4) ? NUM_BOOKS - 3 : 1;

  // Slot as the testbench plays the level path
  typedef struct {
    gob_slot_t  slot;
    bit         far_key;
    bit         rd;
    bit         wr;
    bit         zero_choice;
    int         level_pick;
    gob_level_t new_level;
    bit         expect_full;
    bit         full_known;
  } tb_slot_t;

  // One engine request and what it returned
  typedef struct {
    gob_far_op_e op;
    int          book;
    bit          side;
    int          offset;
    int          epoch;
    gob_level_t  level;
    bit          high;
    int          gnt_cycle;
    int          bound;
  } tb_req_t;

  logic clk;
  logic rst_n;
  logic init_done;

  gob_pipe_if pipe ();
  gob_far_if far_bus ();
  gob_fareng_if rc0_bus ();
  gob_fareng_if rc1_bus ();
  gob_fareng_if pull_bus ();
  gob_bookst_if bookst_bus ();

  virtual gob_fareng_if eng_bus[PORTS];

  gob_far u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .far      (far_bus.far),
      .rc0      (rc0_bus.far),
      .rc1      (rc1_bus.far),
      .pull     (pull_bus.far),
      .bookst   (bookst_bus.far),
      .init_done(init_done)
  );

  far_ref    model;
  tb_slot_t  stage        [ 1:STAGES];
  tb_slot_t  plan_queue   [        $];
  ref_plan_t last_plan;
  tb_req_t   todo         [    PORTS] [$];
  tb_req_t   outstanding  [    PORTS] [$];
  tb_req_t   held         [    PORTS];
  bit        holding      [    PORTS];
  longint    deleted_keys [        $];
  int        deleted_at   [        $];
  int        epoch_of     [NUM_BOOKS];

  int        cycle;
  int        errors;
  int        main_checked;
  int        full_seen;
  int        full_exact;
  int        eng_done;
  int        near_checked;
  int        sweep_passes;
  int        grants;
  int        retries;
  int        held_writes;
  int        sweep_held;
  bit        traffic_on;

  // Phase knobs
  int        main_rate;
  int        phantom_rate;
  int        zero_rate;
  int        pool_books;
  int        pool_offsets;
  int        book_first;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Book epochs for the sweeper
  for (genvar lookup = 0; lookup < FAR_SWEEP_LOOKUPS; lookup++) begin : g_sweep_epoch
    assign bookst_bus.far_sweep_epoch[lookup] = EPOCH_W'(epoch_of[bookst_bus.far_sweep_book[lookup]]);
  end

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: tb_far stopped after %0d errors", errors);
  endtask

  function automatic gob_level_t random_level();
    gob_level_t level;
    level.qty   = $urandom_range(1, 1_000_000);
    level.count = CNT_W'($urandom_range(1, 200));
    return level;
  endfunction

  function automatic tb_slot_t idle_slot();
    tb_slot_t entry;
    entry.slot        = '0;
    entry.far_key     = 1'b0;
    entry.rd          = 1'b0;
    entry.wr          = 1'b0;
    entry.zero_choice = 1'b0;
    entry.level_pick  = 0;
    entry.new_level   = '0;
    entry.expect_full = 1'b0;
    entry.full_known  = 1'b0;
    return entry;
  endfunction

  // Main slot on one level, far or held in the level store
  function automatic tb_slot_t main_slot(int book, bit side, int offset, bit far_key, bit rd,
                                         bit zero_choice);
    tb_slot_t entry = idle_slot();
    entry.slot.valid     = 1'b1;
    entry.slot.kind      = SLOT_EVENT;
    entry.slot.tracked   = 1'b1;
    entry.slot.lvl_valid = 1'b1;
    entry.slot.book      = BOOK_W'(book);
    entry.slot.side      = side;
    entry.slot.offset    = OFFSET_W'(offset);
    entry.slot.epoch     = EPOCH_W'(epoch_of[book]);
    entry.far_key        = far_key;
    entry.rd             = rd;
    entry.wr             = far_key;
    entry.zero_choice    = zero_choice;
    return entry;
  endfunction

  // Engine slot that zeroes the counts of a book
  function automatic tb_slot_t zero_slot(int book);
    tb_slot_t entry = idle_slot();
    entry.slot.valid         = 1'b1;
    entry.slot.kind          = SLOT_ENGINE;
    entry.slot.eng.book      = BOOK_W'(book);
    entry.slot.eng.side_zero = 1'b1;
    return entry;
  endfunction

  // Random main slot from the phase's key pool
  function automatic tb_slot_t random_main();
    int book = book_first + $urandom_range(0, pool_books - 1);
    bit side = $urandom_range(0, 1);
    int offset = ($urandom_range(0, pool_offsets - 1) * 37) % RANGE_TICKS;
    int pick = $urandom_range(0, 99);
    if (pick < phantom_rate) begin
      // Window levels use odd offsets, far levels multiples of 37 below, so the pools differ
      return main_slot(book, side, (offset | 1) ^ 16'h2000, 1'b0, 1'b1, 1'b0);
    end
    return main_slot(book, side, offset, 1'b1, 1'b1, $urandom_range(0, 99) < zero_rate);
  endfunction

  // Decide the S11 write of the slot in s[11] and apply it to the model
  task automatic play_s11(ref tb_slot_t entry);
    longint    key;
    bit        hit;
    bit        found;
    int        bank;
    int        row;
    int        way;
    ref_plan_t plan;
    int        bound;

    plan.valid = 1'b0;
    if (!(entry.slot.valid && entry.rd)) begin
      last_plan = plan;
      return;
    end

    key = key_of(entry.slot.book, entry.slot.side, entry.slot.offset);
    hit = model.find(key, last_plan, bank, row, way);
    entry.new_level = entry.zero_choice ? '0 : random_level();

    if (!hit && entry.new_level.count != 0) begin
      found = model.choose(key, last_plan, bank, row, way);
    end else begin
      found = hit;
    end

    // Placement and full decision
    entry.expect_full = 1'b0;
    entry.full_known  = model.exact;
    if (entry.wr && !hit && entry.new_level.count != 0) begin
      if (model.exact) begin
        entry.expect_full = !found;
      end else begin
        bound = model.row_bound(key) + 2;
        entry.full_known = bound < FAR_WAYS * FAR_BANKS;
        entry.expect_full = 1'b0;
      end
    end

    // Plan seen by the next slot, written or not
    if (hit || (found && entry.new_level.count != 0)) begin
      plan.valid = 1'b1;
      plan.bank  = bank;
      plan.row   = row;
      plan.way   = way;
      plan.key   = key;
      plan.level = entry.new_level;
    end
    last_plan = plan;
  endtask

  // Apply the write once the full flag is known
  task automatic apply_s11(tb_slot_t entry, bit dut_full);
    longint key;
    if (!(entry.slot.valid && entry.rd)) return;
    key = key_of(entry.slot.book, entry.slot.side, entry.slot.offset);

    if (entry.full_known && dut_full != entry.expect_full) begin
      fail($sformatf(
           "far full %0b, expected %0b for book %0d side %0d offset %0d",
           dut_full,
           entry.expect_full,
           entry.slot.book,
           entry.slot.side,
           entry.slot.offset
           ));
    end
    if (dut_full) begin
      full_seen++;
      if (entry.full_known) full_exact++;
      last_plan.valid = 1'b0;
    end
    if (!entry.wr) return;

    if (model.exact && last_plan.valid && !dut_full) begin
      if (entry.new_level.count != 0) begin
        model.place(key, last_plan.bank, last_plan.row, last_plan.way, entry.new_level);
      end else begin
        model.remove_slot(last_plan.bank, last_plan.row, last_plan.way);
      end
    end
    if (entry.new_level.count == 0 && model.levels.exists(key)) begin
      hold_delete(key);
    end
    if (!dut_full) begin
      model.set_level(key, entry.new_level);
    end
  endtask

  // Deleted levels may still wait in a bank buffer for a while
  task automatic hold_delete(longint key);
    model.add_users(key, 1);
    deleted_keys.push_back(key);
    deleted_at.push_back(cycle);
  endtask

  task automatic age_deletes();
    while (deleted_at.size() > 0 && cycle - deleted_at[0] > DELETE_HOLD) begin
      model.add_users(deleted_keys[0], -1);
      void'(deleted_keys.pop_front());
      void'(deleted_at.pop_front());
    end
  endtask

  // Check the S10 result of the slot in s[10]
  task automatic check_s10(tb_slot_t entry);
    longint     key;
    gob_level_t expected;
    if (!(entry.slot.valid && entry.rd)) return;

    // A window level's phantom plan depends on the exact placement, known only in exact mode
    if (!entry.far_key && !model.exact) return;
    key = key_of(entry.slot.book, entry.slot.side, entry.slot.offset);
    if (last_plan.valid && last_plan.key == key) begin
      expected = last_plan.level;
    end else begin
      expected = entry.far_key ? model.value(key) : '0;
    end
    main_checked++;
    if (far_bus.value !== expected || far_bus.hit !== (expected.count != 0)) begin
      fail($sformatf(
           "S10 value %p hit %0b, expected %p for book %0d side %0d offset %0d",
           far_bus.value,
           far_bus.hit,
           expected,
           entry.slot.book,
           entry.slot.side,
           entry.slot.offset
           ));
    end
  endtask

  // Expected engine response, applied to the model in response order
  task automatic engine_response(int port, tb_req_t request);
    longint     key = key_of(request.book, request.side, request.offset);
    gob_level_t old = model.value(key);
    bit         found;
    int         bucket;
    int         count;
    eng_done++;
    case (request.op)
      FAR_LOOKUP: begin
        if (eng_bus[port].rsp_hit !== (old.count != 0) || (old.count != 0
            && eng_bus[port].rsp_level !== old)) begin
          fail($sformatf(
               "port %0d lookup of %0d/%0d/%0d: hit %0b level %p, expected %p",
               port,
               request.book,
               request.side,
               request.offset,
               eng_bus[port].rsp_hit,
               eng_bus[port].rsp_level,
               old
               ));
        end
      end
      FAR_INSERT: begin
        // Levels live now or deleted lately, the main plan and two engine claims bound the
        // taken candidates, since an insert whose free slots lie only in rows of the main slot
        // in S10 chooses again later
        request.bound = model.row_bound(key) + 3;
        if (eng_bus[port].rsp_full) begin
          full_seen++;
          if (old.count != 0 || request.bound < FAR_WAYS * FAR_BANKS) begin
            fail($sformatf(
                 "port %0d insert of %0d/%0d/%0d full with at most %0d slots taken",
                 port,
                 request.book,
                 request.side,
                 request.offset,
                 request.bound
                 ));
          end
        end else begin
          model.set_level(key, request.level);
        end
      end
      FAR_DELETE: begin
        if (eng_bus[port].rsp_hit !== (old.count != 0)) begin
          fail($sformatf(
               "port %0d delete of %0d/%0d/%0d: hit %0b, expected %0b",
               port,
               request.book,
               request.side,
               request.offset,
               eng_bus[port].rsp_hit,
               old.count != 0
               ));
        end
        if (old.count != 0) begin
          hold_delete(key);
          model.set_level(key, '0);
        end
      end
      default: begin
        found = model.nearest(request.book, request.side, request.offset >> 6, request.high, bucket,
                              count);
        near_checked++;
        if (eng_bus[port].rsp_found !== found || (found && (eng_bus[port].rsp_bucket !== 8'(bucket)
            || eng_bus[port].rsp_count !== FAR_CNT_W'(count)))) begin
          fail($sformatf(
               "port %0d nearest of %0d/%0d from %0d high %0b: %0b %0d %0d, expected %0b %0d %0d",
               port,
               request.book,
               request.side,
               request.offset >> 6,
               request.high,
               eng_bus[port].rsp_found,
               eng_bus[port].rsp_bucket,
               eng_bus[port].rsp_count,
               found,
               bucket,
               count
               ));
        end
      end
    endcase
  endtask

  // Drive the engine ports and take their grants and responses
  task automatic drive_ports();
    for (int port = 0; port < PORTS; port++) begin
      if (!holding[port] && todo[port].size() > 0) begin
        held[port]    = todo[port].pop_front();
        holding[port] = 1'b1;
      end
      eng_bus[port].req         = holding[port];
      eng_bus[port].op          = held[port].op;
      eng_bus[port].book        = BOOK_W'(held[port].book);
      eng_bus[port].side        = held[port].side;
      eng_bus[port].epoch       = EPOCH_W'(held[port].epoch);
      eng_bus[port].offset      = OFFSET_W'(held[port].offset);
      eng_bus[port].level       = held[port].level;
      eng_bus[port].toward_high = held[port].high;
    end
  endtask

  task automatic sample_ports();
    for (int port = 0; port < PORTS; port++) begin
      if (eng_bus[port].rsp_valid) begin
        if (outstanding[port].size() == 0) begin
          fail($sformatf("port %0d response with nothing asked", port));
        end else begin
          engine_response(port, outstanding[port].pop_front());
        end
      end
      if (outstanding[port].size() > 0 && cycle - outstanding[port][0].gnt_cycle > RSP_TIMEOUT) begin
        fail($sformatf("port %0d response missing after %0d cycles", port, RSP_TIMEOUT));
        void'(outstanding[port].pop_front());
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (eng_bus[port].gnt) begin
        if (!holding[port]) begin
          fail($sformatf("port %0d granted with no request", port));
        end else begin
          held[port].gnt_cycle = cycle;
          held[port].bound     = FAR_WAYS * FAR_BANKS;
          outstanding[port].push_back(held[port]);
          holding[port] = 1'b0;
          grants++;
        end
      end
    end
  endtask

  // One cycle: move the slots, play S11, check S10 and the ports
  task automatic step(tb_slot_t next);
    @(negedge clk);
    cycle++;
    for (int n = STAGES; n >= 2; n--) stage[n] = stage[n-1];
    stage[1] = next;
    for (int n = 1; n <= STAGES; n++) pipe.s[n] = stage[n].slot;

    far_bus.rd = stage[7].slot.valid && stage[7].rd;
    play_s11(stage[11]);
    far_bus.wr        = stage[11].slot.valid && stage[11].rd && stage[11].wr;
    far_bus.new_level = stage[11].new_level;
    drive_ports();
    #1;
    apply_s11(stage[11], far_bus.full);
    if (far_bus.full && !(stage[11].slot.valid && stage[11].wr)) fail("full without a write");
    check_s10(stage[10]);
    sample_ports();
    age_deletes();
    if (bookst_bus.far_sweep_pass) sweep_passes++;
    if (u_dut.u_eng.retry) retries++;
    if (u_dut.u_sweep.stall && !u_dut.u_sweep.again) sweep_held++;
    for (int bank = 0; bank < FAR_BANKS; bank++) begin
      if (u_dut.buf_head[bank].valid && !u_dut.buf_pop[bank]) held_writes++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(idle_slot());
  endtask

  // Reset in the middle of whatever is in flight
  task automatic do_reset(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 1; n <= STAGES; n++) begin
      stage[n]  = idle_slot();
      pipe.s[n] = '0;
    end
    for (int port = 0; port < PORTS; port++) begin
      todo[port].delete();
      outstanding[port].delete();
      holding[port] = 1'b0;
    end
    far_bus.rd = 1'b0;
    far_bus.wr = 1'b0;
    drive_ports();
    repeat (low_cycles) @(negedge clk);
    last_plan.valid = 1'b0;
    deleted_keys.delete();
    deleted_at.delete();
    model.clear();
    rst_n = 1'b1;
    wait_init();
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done) begin
      idle(1);
      waited++;
      if (waited > 8192) $fatal(1, "FAIL: far store not initialized after %0d cycles", waited);
    end
    $display("tb_far: initialized in %0d cycles", waited);
  endtask

  // Let every request finish
  task automatic drain_ports();
    int waited = 0;
    while (waited < 2000) begin
      bit busy = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (holding[port] || todo[port].size() > 0 || outstanding[port].size() > 0) busy = 1'b1;
      end
      if (!busy) break;
      idle(1);
      waited++;
    end
    if (waited >= 2000) fail("engine requests did not finish");
    idle(40);
  endtask

  // Random main traffic at up to one slot a cycle
  task automatic main_traffic(int cycles);
    repeat (cycles) begin
      if ($urandom_range(0, 99) < main_rate) begin
        step(random_main());
      end else begin
        step(idle_slot());
      end
    end
  endtask

  // Two new far levels in consecutive slots that land in the two free ways of one row
  task automatic same_row_pairs(int pairs);
    int done = 0;
    for (int attempt = 0; attempt < 20 * pairs && done < pairs; attempt++) begin
      int        bank = $urandom_range(0, FAR_BANKS - 1);
      int        row = $urandom_range(0, FAR_ROWS - 1);
      ref_slot_t victim                                  [2];
      longint    first;
      longint    second;
      int        bank1;
      int        row1;
      int        way1;
      int        bank2;
      int        row2;
      int        way2;
      ref_plan_t none;
      ref_plan_t claim;
      bit        full_row = 1'b1;

      // Free two ways of a full row of main levels
      for (int way = 0; way < FAR_WAYS; way++) begin
        ref_slot_t entry = model.slots[bank][row][way];
        if (!entry.valid || entry.book >= MAIN_BOOKS) full_row = 1'b0;
      end
      if (!full_row) continue;
      victim[0] = model.slots[bank][row][1];
      victim[1] = model.slots[bank][row][2];
      for (int index = 0; index < 2; index++) begin
        step(main_slot(
             victim[index].book, victim[index].side, victim[index].offset, 1'b1, 1'b1, 1'b1));
      end
      idle(STAGES);

      // Two new levels whose only free candidates are those two ways
      none.valid = 1'b0;
      first = -1;
      second = -1;
      for (int search = 0; search < 1000 * FAR_ROWS && second < 0; search++) begin
        longint key = key_of(
            $urandom_range(
                0, MAIN_BOOKS - 1
            ),
            $urandom_range(
                0, 1
            ),
            $urandom_range(
                0, RANGE_TICKS - 1)
        );
        if (model.value(key).count != 0 || far_row(bank, key) != row || key == first) continue;
        if (first < 0) begin
          if (model.choose(key, none, bank1, row1, way1) && bank1 == bank) begin
            first       = key;
            claim.valid = 1'b1;
            claim.bank  = bank1;
            claim.row   = row1;
            claim.way   = way1;
            claim.key   = key;
          end
        end else if (model.choose(key, claim, bank2, row2, way2) && bank2 == bank) begin
          second = key;
        end
      end
      if (second < 0) continue;

      // Back to back, then read both again
      step(main_slot(key_book(first), key_side(first), key_offset(first), 1'b1, 1'b1, 1'b0));
      step(main_slot(key_book(second), key_side(second), key_offset(second), 1'b1, 1'b1, 1'b0));
      step(main_slot(key_book(first), key_side(first), key_offset(first), 1'b1, 1'b1, 1'b0));
      step(main_slot(key_book(second), key_side(second), key_offset(second), 1'b1, 1'b1, 1'b0));
      idle(STAGES);
      done++;
    end
    $display("tb_far: %0d pairs of new levels in one row", done);
    if (done == 0) fail("no row found for a pair of new levels");
  endtask

  // Fill the store to one free slot with levels aimed at the free slots
  task automatic fill_store();
    int inserted = 0;
    while (model.free_slots() > 1) begin
      int target_bank;
      int target_row;
      bit placed = 1'b0;
      void'(model.first_free(target_bank, target_row));
      for (int attempt = 0; attempt < 1000 * FAR_ROWS; attempt++) begin
        int book = book_first + $urandom_range(0, pool_books - 1);
        bit side = $urandom_range(0, 1);
        int offset = $urandom_range(0, RANGE_TICKS - 1);
        longint key = key_of(book, side, offset);
        if (model.value(key).count != 0) continue;
        if (far_row(target_bank, key) != target_row) continue;
        step(main_slot(book, side, offset, 1'b1, 1'b1, 1'b0));
        idle(model.free_slots() <= 2 * STAGES ? STAGES : 1);
        placed = 1'b1;
        inserted++;
        if (inserted % 128 == 0) begin
          $display("tb_far: %0d levels inserted, %0d slots free", inserted, model.free_slots());
        end
        break;
      end
      if (!placed) begin
        fail($sformatf("no key found for bank %0d row %0d", target_bank, target_row));
        break;
      end
    end
    idle(20);
    $display("tb_far: store filled with %0d levels, %0d slot free", model.levels.size(),
             model.free_slots());
  endtask

  // Leave exactly one slot free
  task automatic free_one();
    while (model.free_slots() == 0) begin
      ref_slot_t entry = model.slots[0][0][0];
      step(main_slot(entry.book, entry.side, entry.offset, 1'b1, 1'b1, 1'b1));
      idle(20);
    end
    if (model.free_slots() != 1)
      fail($sformatf("%0d slots free, one expected", model.free_slots()));
  endtask

  // The free slot of a full store, and a key of a book whose candidates include it
  function automatic longint key_for_slot(int book, int bank, int row);
    for (int attempt = 0; attempt < 1000 * FAR_ROWS; attempt++) begin
      bit side = $urandom_range(0, 1);
      int offset = $urandom_range(0, RANGE_TICKS - 1);
      longint key = key_of(book, side, offset);
      if (model.value(key).count == 0 && far_row(bank, key) == row) return key;
    end
    return -1;
  endfunction

  // An engine insert and a main insert race for the one free slot
  task automatic race_for_slot(int lead);
    int      bank;
    int      row;
    int      way;
    bit      picked = 1'b0;
    longint  main_key;
    longint  eng_key;
    int      eng_book = NUM_BOOKS - 1;
    tb_req_t request;
    bit      eng_full;
    bit      main_full;
    int      before_full = full_seen;

    picked = model.first_free(bank, row);
    for (int w = FAR_WAYS - 1; w >= 0; w--) begin
      if (!model.slots[bank][row][w].valid) way = w;
    end
    main_key = key_for_slot(book_first, bank, row);
    eng_key  = key_for_slot(eng_book, bank, row);
    if (main_key < 0 || eng_key < 0) begin
      fail("no key found for the race");
      return;
    end

    request.op     = FAR_INSERT;
    request.book   = eng_book;
    request.side   = key_side(eng_key);
    request.offset = key_offset(eng_key);
    request.epoch  = epoch_of[eng_book];
    request.level  = random_level();
    request.high   = 1'b0;

    // The main slot reaches S10 lead cycles after the engine's E2, nine cycles after issue
    model.exact    = 1'b0;
    step(main_slot(book_first, key_side(main_key), key_offset(main_key), 1'b1, 1'b1, 1'b0));
    repeat (6 - lead) step(idle_slot());
    todo[0].push_back(request);
    drain_ports();
    idle(20);

    // Exactly one of the two took the slot
    eng_full  = model.value(eng_key).count == 0;
    main_full = model.value(main_key).count == 0;
    if (eng_full == main_full) begin
      fail($sformatf("race with lead %0d: engine full %0b, main full %0b", lead, eng_full, main_full
           ));
    end
    if (full_seen - before_full != 1) begin
      fail($sformatf("race with lead %0d: %0d full reports", lead, full_seen - before_full));
    end

    // Return to one free slot, the winner placed where the slot was
    if (!main_full) begin
      model.place(main_key, bank, row, way, model.value(main_key));
    end else begin
      model.place(eng_key, bank, row, way, model.value(eng_key));
    end
    model.exact = 1'b1;
    if (!main_full) begin
      step(main_slot(book_first, key_side(main_key), key_offset(main_key), 1'b1, 1'b1, 1'b1));
    end else begin
      request.op = FAR_DELETE;
      todo[0].push_back(request);
      drain_ports();
      model.remove_slot(bank, row, way);
    end
    idle(20);
  endtask

  // An engine insert and a main insert want the same free way of one row, in a store with room
  task automatic race_for_row(int lead);
    int      eng_book = NUM_BOOKS - 1;
    int      main_offset = $urandom_range(0, RANGE_TICKS - 1);
    bit      main_side = $urandom_range(0, 1);
    longint  main_key = key_of(book_first, main_side, main_offset);
    longint  eng_key = -1;
    tb_req_t request;

    for (int attempt = 0; attempt < 1000 * FAR_ROWS && eng_key < 0; attempt++) begin
      longint key = key_of(eng_book, $urandom_range(0, 1), $urandom_range(0, RANGE_TICKS - 1));
      if (model.value(key).count == 0 && far_row(0, key) == far_row(0, main_key)) eng_key = key;
    end
    if (eng_key < 0 || model.value(main_key).count != 0) begin
      fail("no key pair found for the row race");
      return;
    end

    request.op     = FAR_INSERT;
    request.book   = eng_book;
    request.side   = key_side(eng_key);
    request.offset = key_offset(eng_key);
    request.epoch  = epoch_of[eng_book];
    request.level  = random_level();
    request.high   = 1'b0;

    model.exact    = 1'b0;
    step(main_slot(book_first, main_side, main_offset, 1'b1, 1'b1, 1'b0));
    repeat (6 - lead) step(idle_slot());
    todo[0].push_back(request);
    drain_ports();

    // Both levels kept, then both read back and removed
    if (model.value(main_key).count == 0 || model.value(eng_key).count == 0) begin
      fail($sformatf("row race with lead %0d dropped a level", lead));
    end
    step(main_slot(book_first, main_side, main_offset, 1'b1, 1'b1, 1'b1));
    request.op = FAR_LOOKUP;
    todo[0].push_back(request);
    request.op = FAR_DELETE;
    todo[0].push_back(request);
    drain_ports();

    // Both slots are free again, as the model has them
    model.exact = 1'b1;
  endtask

  // Every live level removed through the main path
  task automatic drain_main();
    longint keys[$];
    foreach (model.levels[key]) begin
      if (key_book(key) < MAIN_BOOKS) keys.push_back(key);
    end
    foreach (keys[index]) begin
      step(main_slot(
           key_book(keys[index]), key_side(keys[index]), key_offset(keys[index]), 1'b1, 1'b1, 1'b1
           ));
    end
    idle(20);
  endtask

  // Nearest queries of every bucket start on some book sides
  task automatic check_nearest(int first_book, int books, int queries);
    // Counts change from S12 through a short pipeline, after the model applies a slot at S11
    idle(STAGES);
    for (int index = 0; index < queries; index++) begin
      tb_req_t request;
      request.op     = FAR_NEAREST;
      request.book   = first_book + $urandom_range(0, books - 1);
      request.side   = $urandom_range(0, 1);
      request.offset = $urandom_range(0, RANGE_TICKS - 1);
      request.epoch  = epoch_of[request.book];
      request.level  = '0;
      request.high   = $urandom_range(0, 1);
      todo[$urandom_range(0, PORTS-1)].push_back(request);
    end
    drain_ports();
  endtask

  // Random engine work on books of each port's own
  function automatic tb_req_t random_request(int port, int offsets);
    tb_req_t request;
    int      pick = $urandom_range(0, 99);
    request.book   = NUM_BOOKS - 1 - port;
    request.side   = $urandom_range(0, 1);
    request.offset = ($urandom_range(0, offsets - 1) * 53) % RANGE_TICKS;
    request.epoch  = epoch_of[request.book];
    request.level  = random_level();
    request.high   = $urandom_range(0, 1);
    if (pick < 35) request.op = FAR_INSERT;
    else if (pick < 60) request.op = FAR_DELETE;
    else if (pick < 90) request.op = FAR_LOOKUP;
    else request.op = FAR_NEAREST;
    return request;
  endfunction

  task automatic engine_traffic(int cycles, int eng_rate, int offsets);
    model.exact = 1'b0;
    repeat (cycles) begin
      for (int port = 0; port < PORTS; port++) begin
        if (todo[port].size() < 2 && $urandom_range(0, 99) < eng_rate) begin
          todo[port].push_back(random_request(port, offsets));
        end
      end
      if ($urandom_range(0, 99) < main_rate) step(random_main());
      else step(idle_slot());
    end
  endtask

  // Move one book to a new epoch and zero its counts in an engine slot
  task automatic begin_epoch(int book);
    idle(STAGES);
    epoch_of[book] = (epoch_of[book] + 1) % 16;
    model.new_epoch(book);
    step(zero_slot(book));
    idle(20);
  endtask

  // Wait for two sweeper passes past the count given and drop the stale levels from the model
  task automatic await_sweep(int passes, output int waited);
    waited = 0;
    while (sweep_passes < passes + 2 && waited < 3 * SWEEP_CYCLES) begin
      idle(1);
      waited++;
    end
    if (sweep_passes < passes + 2) fail("far sweeper did not finish two passes");
    model.swept();
  endtask

  // A new epoch for one book, its counts zeroed by an engine slot
  task automatic stale_epoch(int book);
    int waited;
    begin_epoch(book);
    await_sweep(sweep_passes, waited);
    $display("tb_far: book %0d to epoch %0d, swept in %0d cycles", book, epoch_of[book], waited);
  endtask

  // A new epoch for one book, swept while the engines work on their own books for one sweep
  // length. An engine insert takes the write buffers in its cycle, so the sweeper must hold a
  // stale row and push it later.
  task automatic stale_epoch_busy(int book, int eng_rate);
    int passes;
    int waited;
    int held_before = sweep_held;
    int saved_rate = main_rate;
    begin_epoch(book);
    passes = sweep_passes;

    // Run the engines alone, then let the sweeper finish
    main_rate = 0;
    engine_traffic(SWEEP_CYCLES, eng_rate, 64);
    main_rate = saved_rate;
    drain_ports();
    await_sweep(passes, waited);
    $display("tb_far: book %0d to epoch %0d, swept with the engines busy, %0d pushes held", book,
             epoch_of[book], sweep_held - held_before);
  endtask

  // Engine operations a cycle with every port busy, each port moving the levels of one bucket
  // when local is set, as a slide does, or of many buckets otherwise
  task automatic throughput(int cycles, bit local_bucket);
    int  start_grants;
    int  start_cycle;
    real rate;
    model.exact  = 1'b0;
    start_grants = grants;
    start_cycle  = cycle;
    repeat (cycles) begin
      for (int port = 0; port < PORTS; port++) begin
        if (todo[port].size() < 2) begin
          tb_req_t request = random_request(port, 24);
          if (request.op == FAR_NEAREST) request.op = FAR_LOOKUP;
          if (local_bucket) request.offset = 64 * (port + 5) + $urandom_range(0, 23);
          todo[port].push_back(request);
        end
      end
      step(random_main());
    end
    rate = real'(grants - start_grants) / real'(cycle - start_cycle);
    $display(
        "tb_far: %s buckets: engine operations %0d in %0d cycles (%0.3f a cycle), main slots on far levels",
        local_bucket ? "one bucket a port" : "many", grants - start_grants, cycle - start_cycle,
        rate);
    if (local_bucket && rate < 0.9) begin
      fail("engines ran fewer than 0.9 far operations a cycle");
    end
    drain_ports();
  endtask

  initial begin
    int cycles_scale;
    if (!$value$plusargs("scale=%d", cycles_scale)) cycles_scale = 1;
    model = new();
    foreach (epoch_of[book]) epoch_of[book] = 0;
    foreach (holding[port]) holding[port] = 1'b0;
    last_plan.valid = 1'b0;
    for (int n = 1; n <= STAGES; n++) begin
      stage[n]  = idle_slot();
      pipe.s[n] = '0;
    end
    pipe.ord_fwd_sel = '0;
    pipe.lvl_fwd_sel = '0;
    pipe.side_older = '0;
    far_bus.rd = 1'b0;
    far_bus.wr = 1'b0;
    far_bus.new_level = '0;
    eng_bus[0] = rc0_bus;
    eng_bus[1] = rc1_bus;
    eng_bus[2] = pull_bus;
    for (int port = 0; port < PORTS; port++) begin
      held[port].op     = FAR_LOOKUP;
      held[port].book   = 0;
      held[port].side   = 1'b0;
      held[port].offset = 0;
      held[port].epoch  = 0;
      held[port].level  = '0;
      held[port].high   = 1'b0;
    end
    drive_ports();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    // Engine and main inserts for one free way of an empty row
    book_first = 0;
    for (int lead = -4; lead <= 4; lead++) begin
      race_for_row(lead);
    end
    $display("tb_far: engine and main races for one row done");

    // Main path on a small pool, exact placement
    $display("tb_far: main traffic, exact model");
    book_first   = 0;
    pool_books   = (MAIN_BOOKS < 3) ? MAIN_BOOKS : 3;
    pool_offsets = 40;
    main_rate    = 100;
    phantom_rate = 10;
    zero_rate    = 30;
    main_traffic(3000 * cycles_scale);
    main_rate = 70;
    zero_rate = 50;
    main_traffic(2000 * cycles_scale);
    zero_rate = 30;
    check_nearest(0, pool_books, 200);

    // Full store, exact FAR_FULL, and the engine racing the main slot
    if (FAR_ROWS <= 64) begin
      $display("tb_far: fill to one free slot");
      pool_books = MAIN_BOOKS;
      fill_store();
      phantom_rate = 0;
      zero_rate    = 0;
      pool_offsets = 4000;
      main_traffic(400);
      free_one();
      same_row_pairs(8);
      $display("tb_far: %0d FAR_FULL so far, all checked exactly", full_seen);
      if (full_seen == 0) fail("no FAR_FULL in a full store");
      for (int lead = -4; lead <= 4; lead++) begin
        race_for_slot(lead);
      end
      $display("tb_far: engine and main races for the last slot done");
    end else begin
      $display("tb_far: fill and race need at most 64 rows a bank, skipped at %0d", FAR_ROWS);
    end

    // Remove everything, every count back to zero
    drain_main();
    check_nearest(0, MAIN_BOOKS < 8 ? MAIN_BOOKS : 8, 100);

    // Stale epochs
    $display("tb_far: stale epochs");
    pool_books   = (MAIN_BOOKS < 3) ? MAIN_BOOKS : 3;
    pool_offsets = 60;
    zero_rate    = 20;
    phantom_rate = 10;
    main_rate    = 90;
    main_traffic(1500);
    stale_epoch(0);
    main_traffic(1500);
    check_nearest(0, pool_books, 100);

    // Engines with main traffic, bounded placement
    $display("tb_far: engines with main traffic");
    main_rate = 80;
    engine_traffic(4000 * cycles_scale, 60, 64);
    drain_ports();
    check_nearest(NUM_BOOKS - PORTS, PORTS, 100);
    engine_traffic(1000, 90, 64);
    $display("tb_far: reset in mid-traffic");
    do_reset(2);
    main_traffic(1000);
    engine_traffic(1500, 70, 40);
    drain_ports();
    check_nearest(NUM_BOOKS - PORTS, PORTS, 60);

    // Stale epoch swept beside engine inserts
    $display("tb_far: stale epochs with engine traffic");
    main_rate = 90;
    main_traffic(1500);
    stale_epoch_busy(0, 30);
    main_traffic(500);
    check_nearest(0, pool_books, 100);
    check_nearest(NUM_BOOKS - PORTS, PORTS, 60);

    // Engine throughput with every main slot on a far level
    do_reset(1);
    main_rate    = 100;
    phantom_rate = 0;
    throughput(1000, 1'b1);
    throughput(1000, 1'b0);

    idle(50);
    $display(
        "tb_far: %0d main slots checked, %0d engine responses, %0d nearest, %0d full (%0d exact), %0d sweeper passes, %0d engine inserts chosen again, %0d cycles of buffered writes held by main writes",
        main_checked, eng_done, near_checked, full_seen, full_exact, sweep_passes, retries,
        held_writes);
    if (errors == 0) begin
      $display("PASS tb_far");
    end else begin
      $display("FAIL tb_far: %0d errors", errors);
    end
    $finish;
  end

endmodule
