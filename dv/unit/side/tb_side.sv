// Side stage unit testbench

module tb_side;
  import gob_pkg::*;

`ifdef TOPN_LEVELS_1
  localparam int unsigned TOPN_LEVELS = 1;
`else
  localparam int unsigned TOPN_LEVELS = TOPN_PUB;
`endif
`ifdef SIDE_NO_FAR
  localparam bit FAR_LEVELS = 1'b0;
`else
  localparam bit FAR_LEVELS = 1'b1;
`endif
  localparam int unsigned DEFAULT_SLOTS = 20000;
  localparam int unsigned MAX_REPORTS = 20;

  // Slot with what the testbench expects of it
  typedef struct {
    gob_slot_t  slot;
    logic       op;
    logic       state_changed;
    gob_state_e state;
    logic [1:0] mask;
    gob_view_t  view[2];
  } tb_slot_t;

  logic clk;
  logic rst_n;
  logic init_done;

  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_level_if level_bus ();
  gob_refill_if refill_bus ();
  gob_bookst_if bookst_bus ();
  gob_view_if view_bus ();
  gob_win_if win_bus ();
  gob_rc_if rc_bus ();
  gob_stat_if stat_bus ();

  logic level_init_done;

`ifdef SIDE_WITH_LEVEL
  // Level store of the design, its forwarding select played here
  gob_level u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .level    (level_bus.level),
      .refill   (refill_bus.level),
      .init_done(level_init_done)
  );
`else
  assign level_init_done = 1'b1;
`endif

  gob_side #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .level    (level_bus.reader),
      .refill   (refill_bus.topn),
      .bookst   (bookst_bus.reader),
      .view     (view_bus.topn),
      .win      (win_bus.side),
      .rc       (rc_bus.side),
      .stat     (stat_bus.side),
      .init_done(init_done)
  );

  // Level store as the S11 writes leave it
  gob_level_t                  store                 [        2] [NUM_BOOKS][WIN_TICKS];

  // Reference book sides: offset to level, iterated in price order
  gob_level_t                  book_side             [        2] [NUM_BOOKS][int];

  // Levels as the generator sees them, every queued slot applied
  gob_level_t                  planned               [        2] [NUM_BOOKS][WIN_TICKS];

  logic        [  PRICE_W-1:0] base                  [NUM_BOOKS];
  tb_slot_t                    stage                 [ 1:STAGES];
  tb_slot_t                    queue                 [        $];
  logic                        replace_pending_valid;
  logic        [          1:0] replace_pending_mask;
  logic        [LVL_ROW_W-1:0] refill_row_d1;
  logic        [LVL_ROW_W-1:0] refill_row_d2;

  int unsigned                 cycles;
  int unsigned                 random_slots;
  int unsigned                 watchdog_cycles;
  int unsigned                 errors;
  int unsigned                 checked_views;
  int unsigned                 published;
  int unsigned                 last_book;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycles);
    end
  end

  // Idle slot that expects nothing
  function automatic tb_slot_t blank_slot();
    tb_slot_t entry;
    entry.slot          = '0;
    entry.op            = 1'b0;
    entry.state_changed = 1'b0;
    entry.state         = ST_LIVE;
    entry.mask          = '0;
    entry.view[0]       = '0;
    entry.view[1]       = '0;
    return entry;
  endfunction

  // Reference view of one side, bids from the highest price
  function automatic gob_view_t ref_view(input int side, input int book_id);
    gob_view_t view;
    int        offset;
    int        previous;
    int        level_no;
    logic      more;
    view     = '0;
    level_no = 0;
    previous = 0;
    if (side == SIDE_ASK) begin
      more = book_side[side][book_id].first(offset);
    end else begin
      more = book_side[side][book_id].last(offset);
    end
    while (more && level_no < int'(TOPN_LEVELS)) begin
      if (level_no == 0) begin
        view.best_price = base[book_id] + PRICE_W'(offset);
        view.best_qty   = book_side[side][book_id][offset].qty;
        view.best_count = book_side[side][book_id][offset].count;
      end else begin
        view.depth[level_no-1].distance = OFFSET_W'((side == SIDE_ASK) ? offset - previous
                                                                       : previous - offset);
        view.depth[level_no-1].qty = book_side[side][book_id][offset].qty;
        view.depth[level_no-1].count = book_side[side][book_id][offset].count;
      end
      previous = offset;
      level_no++;
      if (side == SIDE_ASK) begin
        more = book_side[side][book_id].next(offset);
      end else begin
        more = book_side[side][book_id].prev(offset);
      end
    end
    view.nlevels = NLEV_W'(level_no);
    return view;
  endfunction

  // Queue one slot and apply its level to the plan
  task automatic push_slot(input gob_slot_kind_e kind, input gob_etype_e etype, input int book_id,
                           input logic side, input int offset, input logic add,
                           input int unsigned qty, input logic count, input logic op,
                           input logic tracked = 1'b1);
    tb_slot_t entry;
    entry                    = blank_slot();
    entry.slot.valid         = 1'b1;
    entry.slot.kind          = kind;
    entry.slot.evt.etype     = etype;
    entry.slot.evt.locate    = LOCATE_W'(book_id + 100);
    entry.slot.evt.seq       = SEQ_W'(queue.size() + cycles);
    entry.slot.evt.timestamp = TS_W'($urandom());
    entry.slot.tracked       = tracked;
    entry.slot.book          = BOOK_W'(book_id);
    entry.slot.lvl_valid     = op;
    entry.slot.side          = side;
    entry.slot.offset        = OFFSET_W'(offset);
    entry.slot.lvl_add       = add;
    entry.slot.lvl_qty       = QTY_W'(qty);
    entry.slot.lvl_cnt       = count;
    entry.state              = ST_LIVE;
    if ($urandom_range(99) < 2) begin
      entry.state_changed = 1'b1;
      entry.state         = ST_STALE;
    end else if ($urandom_range(199) == 0) begin
      entry.state = ST_BUILDING;
    end
    if (op && tracked) begin
      if (add) begin
        planned[side][book_id][offset].qty += QTY_W'(qty);
        planned[side][book_id][offset].count += CNT_W'(count);
      end else begin
        planned[side][book_id][offset].qty -= QTY_W'(qty);
        planned[side][book_id][offset].count -= CNT_W'(count);
        if (planned[side][book_id][offset].count == '0) begin
          planned[side][book_id][offset].qty = '0;
        end
      end
    end
    queue.push_back(entry);
  endtask

  task automatic push_idle(input int unsigned slots);
    tb_slot_t entry;
    repeat (slots) begin
      entry = blank_slot();
      queue.push_back(entry);
    end
  endtask

  task automatic push_add(input int book_id, input logic side, input int offset,
                          input int unsigned qty);
    if (offset < 0 || offset >= int'(WIN_TICKS)) begin
      return;
    end
    push_slot(SLOT_EVENT, EV_ADD, book_id, side, offset, 1'b1, qty, 1'b1, 1'b1);
  endtask

  // Remove one order of a level, all of it when it is the last
  task automatic push_remove(input int book_id, input logic side, input int offset);
    gob_level_t  level;
    int unsigned qty;
    if (offset < 0 || offset >= int'(WIN_TICKS)) begin
      return;
    end
    level = planned[side][book_id][offset];
    if (level.count == '0) begin
      return;
    end
    qty = (level.count == 1) ? level.qty : $urandom_range(level.qty - level.count + 1, 1);
    push_slot(SLOT_EVENT, EV_DELETE, book_id, side, offset, 1'b0, qty, 1'b1, 1'b1);
  endtask

  // Reduce a level without removing an order
  task automatic push_reduce(input int book_id, input logic side, input int offset);
    gob_level_t level;
    if (offset < 0 || offset >= int'(WIN_TICKS)) begin
      return;
    end
    level = planned[side][book_id][offset];
    if (level.qty <= 32'(level.count)) begin
      return;
    end
    push_slot(SLOT_EVENT, EV_CANCEL, book_id, side, offset, 1'b0, $urandom_range(
              level.qty - level.count, 1), 1'b0, 1'b1);
  endtask

  // Move one order of a level to another price on its side
  task automatic push_replace(input int book_id, input logic side, input int from, input int to,
                              input int unsigned qty);
    gob_level_t  level;
    int unsigned old_qty;
    if (from < 0 || to < 0 || to >= int'(WIN_TICKS)) begin
      return;
    end
    level = planned[side][book_id][from];
    if (level.count == '0) begin
      return;
    end
    old_qty = (level.count == 1) ? level.qty : $urandom_range(level.qty - level.count + 1, 1);
    push_slot(SLOT_EVENT, EV_REPLACE, book_id, side, from, 1'b0, old_qty, 1'b1, 1'b1);
    push_slot(SLOT_REPLACE_ADD, EV_REPLACE, book_id, side, to, 1'b1, qty, 1'b1, 1'b1);
  endtask

  // Best or nth occupied offset in the plan, -1 when there is none
  function automatic int planned_level(input int book_id, input logic side, input int nth);
    int seen;
    seen = 0;
    for (int rank = 0; rank < int'(WIN_TICKS); rank++) begin
      int offset;
      offset = (side == SIDE_ASK) ? rank : int'(WIN_TICKS) - 1 - rank;
      if (planned[side][book_id][offset].count != '0) begin
        if (seen == nth) begin
          return offset;
        end
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int planned_levels(input int book_id, input logic side);
    int levels;
    levels = 0;
    for (int offset = 0; offset < int'(WIN_TICKS); offset++) begin
      levels += (planned[side][book_id][offset].count != '0) ? 1 : 0;
    end
    return levels;
  endfunction

  // One random slot, often on the last book
  task automatic push_random(input int book_span);
    int   book_id;
    logic side;
    int   offset;
    int   choice;
    int   levels;
    book_id = ($urandom_range(99) < 30) ? int'(last_book) : $urandom_range(book_span - 1);
    last_book = book_id;
    side = 1'($urandom_range(1));
    choice = $urandom_range(99);
    levels = planned_levels(book_id, side);
    offset = planned_level(book_id, side, $urandom_range(levels > 0 ? levels - 1 : 0, 0) % 9);
    if (choice < 5) begin
      push_idle(1);
    end else if (choice < 7) begin
      push_slot(SLOT_EVENT, EV_ADD, book_id, side, 0, 1'b1, 5, 1'b1, 1'b1, 1'b0);
    end else if (choice < 9) begin
      // An engine slot must leave the side alone even with a stray level operation
`ifdef SIDE_WITH_LEVEL
      push_slot(SLOT_ENGINE, EV_ADD, book_id, side, 0, 1'b1, 5, 1'b1, 1'b0);
`else
      push_slot(SLOT_ENGINE, EV_ADD, book_id, side, 0, 1'b1, 5, 1'b1, 1'b1);
`endif
    end else if (choice < 11) begin
      push_slot(SLOT_EVENT, EV_CANCEL, book_id, side, 0, 1'b0, 0, 1'b0, 1'b0);
    end else if (choice < 50 || offset < 0) begin
      push_add(book_id, side, $urandom_range(WIN_TICKS - 1), $urandom_range(1000, 1));
    end else if (choice < 75) begin
      push_remove(book_id, side, offset);
    end else if (choice < 94) begin
      push_reduce(book_id, side, offset);
    end else if (choice < 95) begin
      // A rejected REPLACE changes no level in either slot
      push_slot(SLOT_EVENT, EV_REPLACE, book_id, side, 0, 1'b0, 0, 1'b0, 1'b0);
      push_slot(SLOT_REPLACE_ADD, EV_REPLACE, book_id, side, 0, 1'b1, 0, 1'b0, 1'b0);
    end else begin
      push_replace(book_id, side, offset, $urandom_range(WIN_TICKS - 1), $urandom_range(500, 1));
    end
  endtask

  // Compare the level store's result with the model
  task automatic check_level();
    tb_slot_t   entry;
    gob_level_t expected_old;
    entry = stage[11];
    if (entry.slot.valid && entry.slot.tracked && entry.slot.lvl_valid
        && entry.slot.kind != SLOT_ENGINE) begin
      expected_old = store[entry.slot.side][entry.slot.book][entry.slot.offset];
      if (!level_bus.valid || level_bus.old_level !== expected_old
          || level_bus.new_level !== planned_step(
              expected_old, entry.slot
          )) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $error("cycle %0d: level result %p, expected old %p", cycles, level_bus.old_level,
                 expected_old);
        end
      end
    end
  endtask

  // Apply the S11 slot to the store and the reference, and form what S12 must show
  task automatic retire_s11();
    tb_slot_t        entry;
    gob_view_t       view_before;
    int              side;
    int              book_id;
    int              offset;
    logic      [1:0] mask;
    logic            active;
    entry   = stage[11];
    side    = int'(entry.slot.side);
    book_id = int'(entry.slot.book);
    offset  = int'(entry.slot.offset);
    active  = entry.slot.valid && entry.slot.tracked && entry.slot.kind != SLOT_ENGINE;
    mask    = '0;
    if (active && entry.slot.lvl_valid) begin
      view_before = ref_view(side, book_id);
      store[side][book_id][offset] = planned_step(store[side][book_id][offset], entry.slot);
      if (store[side][book_id][offset].count == '0) begin
        book_side[side][book_id].delete(offset);
      end else begin
        book_side[side][book_id][offset] = store[side][book_id][offset];
      end
      mask[side] = view_before != ref_view(side, book_id);
    end
    if (active && entry.state_changed) begin
      mask = 2'b11;
    end
    if (active && entry.slot.kind == SLOT_EVENT && entry.slot.evt.etype == EV_REPLACE) begin
      replace_pending_valid = 1'b1;
      replace_pending_mask = mask;
      mask = '0;
    end else if (active && entry.slot.kind == SLOT_REPLACE_ADD) begin
      mask |= replace_pending_valid ? replace_pending_mask : 2'b00;
      replace_pending_valid = 1'b0;
    end else begin
      replace_pending_valid = 1'b0;
    end
    if (entry.state == ST_BUILDING) begin
      mask = '0;
    end
    stage[11].mask = active ? mask : 2'b00;
    if (active) begin
      stage[11].view[0] = ref_view(0, book_id);
      stage[11].view[1] = ref_view(1, book_id);
    end
  endtask

  function automatic gob_level_t planned_step(input gob_level_t level, input gob_slot_t slot);
    gob_level_t result;
    result = level;
    if (slot.lvl_add) begin
      result.qty   = level.qty + slot.lvl_qty;
      result.count = level.count + CNT_W'(slot.lvl_cnt);
    end else begin
      result.qty   = level.qty - slot.lvl_qty;
      result.count = level.count - CNT_W'(slot.lvl_cnt);
    end
    if (result.count == '0) begin
      result.qty = '0;
    end
    return result;
  endfunction

  // Compare the S12 outputs with the reference
  task automatic check_s12();
    tb_slot_t entry;
    entry = stage[12];
    if (view_bus.valid !== (entry.mask != 2'b00)
        || (entry.mask != 2'b00 && view_bus.side_mask !== entry.mask)) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("cycle %0d book %0d: side mask %b valid %b, expected %b", cycles, entry.slot.book,
               view_bus.side_mask, view_bus.valid, entry.mask);
      end
    end
    if (entry.mask != 2'b00) begin
      published++;
      for (int side = 0; side < 2; side++) begin
        checked_views++;
        if (view_bus.view[side] !== entry.view[side]) begin
          errors++;
          if (errors <= MAX_REPORTS) begin
            $error("cycle %0d book %0d side %0d: view %p, expected %p", cycles, entry.slot.book,
                   side, view_bus.view[side], entry.view[side]);
          end
        end
      end
      if (view_bus.book !== entry.slot.book || view_bus.seq !== entry.slot.evt.seq
          || view_bus.state !== entry.state || view_bus.locate !== entry.slot.evt.locate) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $error("cycle %0d: header book %0d seq %0d state %0d", cycles, view_bus.book,
                 view_bus.seq, view_bus.state);
        end
      end
    end
  endtask

  // Snapshot the refill row asked for in S8, view_before the S11 write of this cycle
  task automatic capture_refill();
    logic [LVL_ROW_W-1:0] row;
    row = '0;
    if (refill_bus.req) begin
      for (int lane = 0; lane < int'(LVL_PER_ROW); lane++) begin
        row[lane*LEVEL_W+:LEVEL_W] =
          store[refill_bus.side][refill_bus.book][int'(refill_bus.rrow) * LVL_PER_ROW + lane];
      end
    end
    refill_row_d2 = refill_row_d1;
    refill_row_d1 = row;
  endtask

  // Drive the stage registers and what the other units would return
  task automatic drive_stages();
    tb_slot_t entry;
    for (int n = STAGES; n > 1; n--) begin
      stage[n] = stage[n-1];
    end
    if (queue.size() != 0) begin
      stage[1] = queue.pop_front();
    end else begin
      stage[1] = blank_slot();
    end
    for (int n = 1; n <= int'(STAGES); n++) begin
      pipe.s[n] = stage[n].slot;
    end

    // Match the older slots of the S7 book side as the issue stage does
    for (int k = 0; k < 3; k++) begin
      pipe.side_older[k] = stage[8+k].slot.valid && stage[8+k].slot.tracked
                        && stage[8+k].slot.lvl_valid && stage[7].slot.valid
                        && stage[7].slot.tracked && stage[7].slot.lvl_valid
                        && stage[8+k].slot.book == stage[7].slot.book
                        && stage[8+k].slot.side == stage[7].slot.side;
    end
    entry = stage[11];
`ifdef SIDE_WITH_LEVEL
    pipe.lvl_fwd_sel = '0;
    for (int n = 13; n >= 11; n--) begin
      if (stage[n].slot.valid && stage[n].slot.tracked && stage[n].slot.lvl_valid
          && stage[n].slot.book == stage[10].slot.book && stage[n].slot.side == stage[10].slot.side
          && stage[n].slot.offset == stage[10].slot.offset) begin
        pipe.lvl_fwd_sel = 3'b001 << (n - 11);
      end
    end
    pipe.ord_fwd_sel = '0;
`else
    level_bus.valid     = entry.slot.valid && entry.slot.tracked && entry.slot.lvl_valid
                       && entry.slot.kind != SLOT_ENGINE;
    level_bus.old_level = store[entry.slot.side][entry.slot.book][entry.slot.offset];
    level_bus.new_level = planned_step(level_bus.old_level, entry.slot);
    level_bus.overflow = 1'b0;
    refill_bus.data = refill_row_d2;
`endif
    book_bus.base                = base[stage[5].slot.book];
    bookst_bus.state_s12         = stage[12].state;
    bookst_bus.state_changed_s12 = stage[12].state_changed;
    bookst_bus.quiet_s12         = stage[12].state == ST_BUILDING;
  endtask

  // Run the queue through the pipeline
  task automatic one_cycle();
    @(posedge clk);
    check_s12();
    check_level();
    capture_refill();
    retire_s11();
    @(negedge clk);
    drive_stages();
  endtask

  task automatic run_queue();
    while (queue.size() != 0 || stage[12].slot.valid || stage[11].slot.valid) begin
      one_cycle();
    end
    repeat (STAGES) one_cycle();
  endtask

  // Reset with slots in flight, then start again from empty books
  task automatic reset_under_traffic(input int unsigned cycles_before);
    repeat (cycles_before) one_cycle();
    $display("[%0t] reset with %0d slots queued", $time, queue.size());
    rst_n = 1'b0;
    queue.delete();
    for (int n = 1; n <= int'(STAGES); n++) begin
      stage[n] = blank_slot();
    end
    clear_models();
    replace_pending_valid = 1'b0;
    refill_row_d1 = '0;
    refill_row_d2 = '0;
    drive_stages();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done || !level_init_done) @(posedge clk);
    @(negedge clk);
    $display("[%0t] init walk done again", $time);
  endtask

  // Clear every model after reset
  task automatic clear_models();
    for (int side = 0; side < 2; side++) begin
      for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
        book_side[side][book_id].delete();
        for (int offset = 0; offset < int'(WIN_TICKS); offset++) begin
          store[side][book_id][offset]   = '0;
          planned[side][book_id][offset] = '0;
        end
      end
    end
  endtask

  // Fill a side with single-order levels at a fixed spacing
  task automatic fill_side(input int book_id, input logic side, input int first, input int step,
                           input int levels);
    for (int k = 0; k < levels; k++) begin
      if (first + k * step >= 0 && first + k * step < int'(WIN_TICKS)) begin
        push_add(book_id, side, first + k * step, 10 + k);
      end
    end
  endtask

  task automatic scenario(input string name);
    $display("[%0t] scenario %s: %0d slots", $time, name, queue.size());
    run_queue();
    $display("[%0t] scenario %s done: %0d views checked, %0d errors", $time, name, checked_views,
             errors);
  endtask

  initial begin
    int best;
    cycles                = 0;
    errors                = 0;
    checked_views         = 0;
    published             = 0;
    last_book             = 0;
    refill_row_d1         = '0;
    refill_row_d2         = '0;
    replace_pending_valid = 1'b0;
    replace_pending_mask  = '0;
`ifndef SIDE_WITH_LEVEL
    refill_bus.gnt = 1'b1;
`endif
    rc_bus.wr_win_bucket   = '0;
    rc_bus.wr_bitmap       = '0;
    rc_bus.merge_level     = '0;
    rc_bus.merge_held      = 1'b0;
    rc_bus.merge_locate    = '0;
    rc_bus.merge_seq       = '0;
    rc_bus.merge_timestamp = '0;
    for (int n = 1; n <= int'(STAGES); n++) begin
      stage[n] = blank_slot();
    end
    for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
      base[book_id] = PRICE_W'(1000 * book_id) - PRICE_W'(300);
    end
    clear_models();
    drive_stages();

    // Take the length of the random runs from +slots=N, and scale the watchdog with it
    if (!$value$plusargs("slots=%d", random_slots)) begin
      random_slots = DEFAULT_SLOTS;
    end
    watchdog_cycles = 20 * random_slots + 100000;

    // Reset and walk
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done || !level_init_done) @(posedge clk);
    $display("[%0t] init walk done after %0d cycles", $time, cycles);
    @(negedge clk);

    // Delete the best level, add to it on the next slot
    fill_side(1, SIDE_BID, 20, 3, 12);
    fill_side(1, SIDE_ASK, 30, 2, 12);
    scenario("fill book 1");
    best = planned_level(1, SIDE_BID, 0);
    push_remove(1, SIDE_BID, best);
    push_add(1, SIDE_BID, best, 77);
    best = planned_level(1, SIDE_ASK, 0);
    push_remove(1, SIDE_ASK, best);
    push_add(1, SIDE_ASK, best, 78);
    scenario("delete best then add");

    // Six back-to-back removals of the top six levels, dense and sparse
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < 6; k++) begin
        push_remove(1, 1'(side), planned_level(1, 1'(side), 0));
      end
    end
    scenario("six removals dense");
    fill_side(2, SIDE_ASK, 0, 5, 13);
    fill_side(2, SIDE_BID, 63, -5, 13);
    scenario("fill book 2 sparse");
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < 6; k++) begin
        push_remove(2, 1'(side), planned_level(2, 1'(side), 0));
      end
    end
    scenario("six removals sparse");

    // Burst on one book side
    fill_side(3, SIDE_ASK, 0, 1, 40);
    for (int k = 0; k < 300; k++) begin
      int choice;
      int levels;
      choice = $urandom_range(9);
      levels = planned_levels(3, SIDE_ASK);
      if (choice < 4 || levels == 0) begin
        push_add(3, SIDE_ASK, $urandom_range(WIN_TICKS - 1), $urandom_range(90, 1));
      end else if (choice < 8) begin
        push_remove(3, SIDE_ASK, planned_level(3, SIDE_ASK, $urandom_range(levels - 1) % 10));
      end else begin
        push_reduce(3, SIDE_ASK, planned_level(3, SIDE_ASK, 0));
      end
    end
    scenario("burst on one side");

    // Sparse books
    push_add(4, SIDE_BID, 0, 5);
    push_add(4, SIDE_BID, 63, 6);
    push_add(4, SIDE_ASK, 63, 7);
    push_add(5, SIDE_ASK, 17, 8);
    push_remove(4, SIDE_BID, 63);
    push_add(4, SIDE_BID, 31, 9);
    push_remove(4, SIDE_BID, 0);
    push_remove(4, SIDE_BID, 31);
    push_add(4, SIDE_BID, 2, 9);
    scenario("sparse books");

    // Replace across the best price
    fill_side(6, SIDE_BID, 40, -2, 10);
    fill_side(6, SIDE_ASK, 44, 2, 10);
    scenario("fill book 6");
    push_replace(6, SIDE_BID, planned_level(6, SIDE_BID, 3), 42, 50);
    push_replace(6, SIDE_BID, planned_level(6, SIDE_BID, 0), 21, 51);
    push_replace(6, SIDE_ASK, planned_level(6, SIDE_ASK, 0), 60, 52);
    push_replace(6, SIDE_ASK, planned_level(6, SIDE_ASK, 4), 43, 53);
    push_replace(6, SIDE_ASK, planned_level(6, SIDE_ASK, 0), planned_level(6, SIDE_ASK, 0), 54);
    scenario("replace across the best");

    // Sustained removals at the top of sides with few levels per refill row
    fill_side(7, SIDE_ASK, 1, LVL_PER_ROW, 2 * LVL_ROWS_PER_WIN);
    fill_side(7, SIDE_BID, WIN_TICKS - 2, -(LVL_PER_ROW / 2 + 1), 3 * LVL_ROWS_PER_WIN);
    scenario("fill book 7 sparse rows");
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < 10; k++) begin
        push_remove(7, 1'(side), planned_level(7, 1'(side), 0));
      end
    end
    scenario("ten removals across rows");
    for (int k = 0; k < 200; k++) begin
      logic side;
      side = 1'($urandom_range(1));
      if ($urandom_range(2) == 0 || planned_levels(7, side) < 3) begin
        push_add(7, side, $urandom_range(WIN_TICKS - 1), $urandom_range(90, 1));
      end else begin
        push_remove(7, side, planned_level(7, side, $urandom_range(1)));
      end
    end
    scenario("removal burst across rows");

    // Churn at the top of sparse sides: remove the best, add near the top and far behind
    fill_side(8, SIDE_ASK, 0, LVL_PER_ROW, LVL_ROWS_PER_WIN);
    fill_side(8, SIDE_BID, WIN_TICKS - 1, -(LVL_PER_ROW - 3), LVL_ROWS_PER_WIN + 4);
    for (int k = 0; k < 2000; k++) begin
      logic side;
      int   choice;
      int   near;
      side   = 1'($urandom_range(1));
      choice = $urandom_range(9);
      near   = planned_level(8, side, 6);
      if (choice < 5 && planned_levels(8, side) > 2) begin
        push_remove(8, side, planned_level(8, side, 0));
      end else if (choice < 8 && near >= 0) begin
        push_add(8, side, (side == SIDE_ASK) ? $urandom_range(near) : $urandom_range(
                 WIN_TICKS - 1, near), $urandom_range(90, 1));
      end else begin
        push_add(8, side, (side == SIDE_ASK) ? $urandom_range(WIN_TICKS - 1, WIN_TICKS / 2
                 ) : $urandom_range(WIN_TICKS / 2), $urandom_range(90, 1));
      end
    end
    scenario("churn at the top");

    // Dense bids from 143 down to 64, then five removals of the best back to back
    if (WIN_TICKS >= 256) begin
      fill_side(9, SIDE_BID, 64, 1, 80);
      scenario("fill book 9 dense");
      for (int k = 0; k < 5; k++) begin
        push_remove(9, SIDE_BID, planned_level(9, SIDE_BID, 0));
      end
      scenario("five removals of the best");
      fill_side(10, SIDE_BID, 64, 1, 80);
      scenario("fill book 10 dense");
      for (int k = 0; k < 7; k++) begin
        push_add(10, SIDE_BID, 70, 3);
      end
      for (int k = 0; k < 5; k++) begin
        push_remove(10, SIDE_BID, planned_level(10, SIDE_BID, 0));
      end
      scenario("seven adds deep, then five removals of the best");
    end

    // Random traffic on fixed seeds, a few books and then all
    for (int k = 0; k < int'(random_slots) / 2; k++) begin
      push_random(3);
    end
    scenario("random on three books");
    for (int k = 0; k < int'(random_slots) / 2; k++) begin
      push_random(int'(NUM_BOOKS));
    end
    scenario("random on all books");

    // Reset under traffic, then check that the books start empty
    for (int k = 0; k < 300; k++) begin
      push_random(4);
    end
    reset_under_traffic(150);
    fill_side(1, SIDE_ASK, 3, 2, 10);
    fill_side(3, SIDE_BID, WIN_TICKS - 3, -3, 10);
    for (int k = 0; k < 200; k++) begin
      push_random(4);
    end
    scenario("after reset");

    if (errors == 0 && checked_views != 0) begin
      $display("PASS: %0d updates, %0d views checked, %0d cycles", published, checked_views,
               cycles);
    end else begin
      $display("FAIL: %0d errors, %0d views checked", errors, checked_views);
      $fatal(1, "side stage testbench failed");
    end
    $finish;
  end

endmodule
