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
`elsif SIDE_WITH_LEVEL
  localparam bit FAR_LEVELS = 1'b0;
`else
  localparam bit FAR_LEVELS = 1'b1;
`endif
  localparam int unsigned DEFAULT_SLOTS = 20000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int BUCKETS = WIN_BUCKETS;
  localparam int RANGE_WINDOW_MAX = RANGE_TICKS / BUCKET_TICKS - WIN_BUCKETS;

  // Slot with what the testbench expects of it
  typedef struct {
    gob_slot_t            slot;
    logic                 op;
    logic                 state_changed;
    gob_state_e           state;
    logic [1:0]           mask;
    gob_view_t            view[2];
    logic                 rd_level;
    logic                 rd_far;
    logic                 trig;
    logic                 trig_jump;
    logic                 held;
    logic [LOCATE_W-1:0]  merge_locate;
    logic [SEQ_W-1:0]     merge_seq;
    logic [TS_W-1:0]      merge_timestamp;
    int                   new_window;
    logic [WIN_TICKS-1:0] new_bitmap;
  } tb_slot_t;

  typedef gob_level_t level_map_t[int];

  // Recentering engine of the testbench, one per book
  typedef enum {
    RC_IDLE,
    RC_WAIT_QUIET,
    RC_RUN
  } rc_state_e;

  // Far pull of one book side
  typedef struct {
    logic                active;
    logic                issued;
    int from;
    logic                held;
    int                  due;
    logic [LOCATE_W-1:0] locate;
    logic [SEQ_W-1:0]    seq;
    logic [TS_W-1:0]     timestamp;
  } pull_t;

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
  // Every level in the level store
  gob_win_if level_win_bus ();
  gob_far_if far_bus ();
  gob_lvleng_if lvleng_bus ();

  assign level_win_bus.rd_level = 1'b1;
  assign level_win_bus.rd_far   = 1'b0;
  assign level_win_bus.pick_far = 1'b0;
  assign level_win_bus.in_far   = 1'b0;
  assign far_bus.hit            = 1'b0;
  assign far_bus.value          = '0;
  assign far_bus.full           = 1'b0;
  assign lvleng_bus.wdata       = '0;

  // Level store of the design, its forwarding select played here
  gob_level u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .level    (level_bus.level),
      .refill   (refill_bus.level),
      .win      (level_win_bus.reader),
      .far      (far_bus.level),
      .lvleng   (lvleng_bus.level),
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

  // Every level of every side as the S11 writes leave it, wherever it lives
  level_map_t                  store                 [        2] [NUM_BOOKS];

  // Levels as the generator sees them, every queued slot applied
  level_map_t                  planned               [        2] [NUM_BOOKS];

  // Window of every side, in buckets from the book's base
  int                          window                [        2] [NUM_BOOKS];

  logic        [  PRICE_W-1:0] base                  [NUM_BOOKS];
  tb_slot_t                    stage                 [ 1:STAGES];
  tb_slot_t                    queue                 [        $];
  tb_slot_t                    engine_queue          [        $];
  tb_slot_t                    parked_slots          [NUM_BOOKS] [        $];
  rc_state_e                   rc_state              [NUM_BOOKS];
  logic                        rc_again              [NUM_BOOKS];
  int                          rc_release            [NUM_BOOKS];
  pull_t                       pull                  [        2] [NUM_BOOKS];
  logic                        owed                  [        2] [NUM_BOOKS];
  int unsigned                 published_cycle       [        2] [NUM_BOOKS];
  int unsigned                 pull_delay;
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
  int unsigned                 triggers;
  int unsigned                 recenters;
  int unsigned                 merges;
  int unsigned                 holds;
  int unsigned                 far_slots;
  int unsigned                 state_reads;
  int unsigned                 release_fills;
  int                          fill_from             [        2] [NUM_BOOKS];
  int                          hold_free_book;
  int                          trigger_wait_book;
  int                          merge_follow_book;
  int                          merge_follow_gap;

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

  task automatic report(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("cycle %0d: %s", cycles, message);
    end
  endtask

  // Idle slot that expects nothing
  function automatic tb_slot_t blank_slot();
    tb_slot_t entry;
    entry.slot            = '0;
    entry.op              = 1'b0;
    entry.state_changed   = 1'b0;
    entry.state           = ST_LIVE;
    entry.mask            = '0;
    entry.view[0]         = '0;
    entry.view[1]         = '0;
    entry.rd_level        = 1'b0;
    entry.rd_far          = 1'b0;
    entry.trig            = 1'b0;
    entry.trig_jump       = 1'b0;
    entry.held            = 1'b0;
    entry.merge_locate    = '0;
    entry.merge_seq       = '0;
    entry.merge_timestamp = '0;
    entry.new_window      = 0;
    entry.new_bitmap      = '0;
    return entry;
  endfunction

  // Level of a map, zero where there is none
  function automatic gob_level_t level_at(input level_map_t levels, input int offset);
    if (levels.exists(offset)) begin
      return levels[offset];
    end
    return '0;
  endfunction

  function automatic logic in_window_of(input int side, input int book_id, input int offset);
    return offset >= window[side][book_id] * int'(BUCKET_TICKS)
        && offset < window[side][book_id] * int'(BUCKET_TICKS) + int'(WIN_TICKS);
  endfunction

  // Every level of a side inside its window
  function automatic logic all_in_window(input int side, input int book_id);
    foreach (store[side][book_id][offset]) begin
      if (!in_window_of(side, book_id, offset)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Offset held at a ring position of a side's window
  function automatic int offset_at_ring(input int side, input int book_id, input int ring);
    int start;
    start = (window[side][book_id] % BUCKETS) * int'(BUCKET_TICKS);
    return window[side][book_id] * int'(BUCKET_TICKS) + ((ring - start + int'(WIN_TICKS)) % int'(WIN_TICKS));
  endfunction

  // A price better than another on a side
  function automatic logic better(input int side, input int offset, input int other);
    return (side == SIDE_ASK) ? offset < other : offset > other;
  endfunction

  // Best offset of a side, -1 when it is empty
  function automatic int best_of(input level_map_t levels, input int side);
    int offset;
    if (levels.size() == 0) begin
      return -1;
    end
    if (side == SIDE_ASK) begin
      void'(levels.first(offset));
    end else begin
      void'(levels.last(offset));
    end
    return offset;
  endfunction

  // Window placed by the first level of an empty side
  function automatic int placed(input int side, input int offset);
    int bucket;
    bucket = offset / int'(BUCKET_TICKS) - ((side == SIDE_ASK) ? 1 : 2);
    if (bucket < 0) begin
      bucket = 0;
    end
    if (bucket > RANGE_WINDOW_MAX) begin
      bucket = RANGE_WINDOW_MAX;
    end
    return bucket;
  endfunction

  // Recentering need of a side: bit 2 a jump, bit 1 a slide up, bit 0 a slide down
  function automatic logic [2:0] need_of(input int side, input int book_id, input int win);
    logic [BUCKETS-1:0] used;
    int                 far_count;
    int                 best;
    int                 best_bucket;
    logic               jump;
    int                 offset;
    logic               more;
    used      = '0;
    far_count = 0;
    more      = store[side][book_id].first(offset);
    while (more) begin
      int position;
      position = offset / int'(BUCKET_TICKS) - win;
      if (position >= 0 && position < BUCKETS) begin
        used[position] = 1'b1;
      end else begin
        far_count++;
      end
      more = store[side][book_id].next(offset);
    end
    best = best_of(store[side][book_id], side);
    jump = (used == '0 && far_count != 0)
        || (best >= 0 && ((side == SIDE_ASK) ? best < win * int'(BUCKET_TICKS)
                                             : best >= (win + BUCKETS) * int'(BUCKET_TICKS)));
    best_bucket = 0;
    for (int position = 0; position < BUCKETS; position++) begin
      if (used[position] && side == SIDE_BID) begin
        best_bucket = position;
      end
    end
    if (side == SIDE_ASK) begin
      for (int position = BUCKETS - 1; position >= 0; position--) begin
        if (used[position]) begin
          best_bucket = position;
        end
      end
    end
    return {
      jump,
      !jump && used != '0 && best_bucket == BUCKETS - 1 && win != RANGE_WINDOW_MAX,
      !jump && used != '0 && best_bucket == 0 && win != 0
    };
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
      more = store[side][book_id].first(offset);
    end else begin
      more = store[side][book_id].last(offset);
    end
    while (more && level_no < int'(TOPN_LEVELS)) begin
      if (level_no == 0) begin
        view.best_price = base[book_id] + PRICE_W'(offset);
        view.best_qty   = store[side][book_id][offset].qty;
        view.best_count = store[side][book_id][offset].count;
      end else begin
        view.depth[level_no-1].distance = OFFSET_W'((side == SIDE_ASK) ? offset - previous
                                                                       : previous - offset);
        view.depth[level_no-1].qty = store[side][book_id][offset].qty;
        view.depth[level_no-1].count = store[side][book_id][offset].count;
      end
      previous = offset;
      level_no++;
      if (side == SIDE_ASK) begin
        more = store[side][book_id].next(offset);
      end else begin
        more = store[side][book_id].prev(offset);
      end
    end
    view.nlevels = NLEV_W'(level_no);
    return view;
  endfunction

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

  // Queue one slot and apply its level to the plan
  task automatic push_slot(input gob_slot_kind_e kind, input gob_etype_e etype, input int book_id,
                           input logic side, input int offset, input logic add,
                           input int unsigned qty, input logic count, input logic op,
                           input logic tracked = 1'b1);
    tb_slot_t   entry;
    gob_level_t level;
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
    if (op && tracked && kind != SLOT_ENGINE) begin
      level = planned_step(level_at(planned[side][book_id], offset), entry.slot);
      if (level.count == '0) begin
        planned[side][book_id].delete(offset);
      end else begin
        planned[side][book_id][offset] = level;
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

  function automatic logic offset_ok(input int offset);
    return offset >= 0 && offset < (FAR_LEVELS ? int'(RANGE_TICKS) : int'(WIN_TICKS));
  endfunction

  task automatic push_add(input int book_id, input logic side, input int offset,
                          input int unsigned qty);
    if (!offset_ok(offset)) begin
      return;
    end
    push_slot(SLOT_EVENT, EV_ADD, book_id, side, offset, 1'b1, qty, 1'b1, 1'b1);
  endtask

  // Remove one order of a level, all of it when it is the last
  task automatic push_remove(input int book_id, input logic side, input int offset);
    gob_level_t  level;
    int unsigned qty;
    if (!offset_ok(offset)) begin
      return;
    end
    level = level_at(planned[side][book_id], offset);
    if (level.count == '0) begin
      return;
    end
    qty = (level.count == 1) ? level.qty : $urandom_range(level.qty - level.count + 1, 1);
    push_slot(SLOT_EVENT, EV_DELETE, book_id, side, offset, 1'b0, qty, 1'b1, 1'b1);
  endtask

  // Reduce a level without removing an order
  task automatic push_reduce(input int book_id, input logic side, input int offset);
    gob_level_t level;
    if (!offset_ok(offset)) begin
      return;
    end
    level = level_at(planned[side][book_id], offset);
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
    if (!offset_ok(from) || !offset_ok(to)) begin
      return;
    end
    level = level_at(planned[side][book_id], from);
    if (level.count == '0) begin
      return;
    end
    old_qty = (level.count == 1) ? level.qty : $urandom_range(level.qty - level.count + 1, 1);
    push_slot(SLOT_EVENT, EV_REPLACE, book_id, side, from, 1'b0, old_qty, 1'b1, 1'b1);
    push_slot(SLOT_REPLACE_ADD, EV_REPLACE, book_id, side, to, 1'b1, qty, 1'b1, 1'b1);
  endtask

  // Best or nth occupied offset in the plan, -1 when there is none
  function automatic int planned_level(input int book_id, input logic side, input int nth);
    int   seen;
    int   offset;
    logic more;
    seen = 0;
    if (side == SIDE_ASK) begin
      more = planned[side][book_id].first(offset);
    end else begin
      more = planned[side][book_id].last(offset);
    end
    while (more) begin
      if (seen == nth) begin
        return offset;
      end
      seen++;
      if (side == SIDE_ASK) begin
        more = planned[side][book_id].next(offset);
      end else begin
        more = planned[side][book_id].prev(offset);
      end
    end
    return -1;
  endfunction

  function automatic int planned_levels(input int book_id, input logic side);
    return planned[side][book_id].size();
  endfunction

  // Price for a new level: anywhere in the window without far levels, and otherwise mostly
  // near the best, sometimes far behind it and rarely ahead of it
  function automatic int new_offset(input int book_id, input logic side);
    int best;
    int choice;
    int offset;
    if (!FAR_LEVELS) begin
      return $urandom_range(WIN_TICKS - 1);
    end
    best = planned_level(book_id, side, 0);
    if (best < 0) begin
      return $urandom_range(RANGE_TICKS - 1);
    end
    choice = $urandom_range(99);
    if (choice < 75) begin
      offset = best + ((side == SIDE_ASK) ? 1 : -1) * $urandom_range(WIN_TICKS * 3 / 4);
    end else if (choice < 97) begin
      offset = best + ((side == SIDE_ASK) ? 1 : -1) * $urandom_range(8 * WIN_TICKS, WIN_TICKS);
    end else begin
      offset = best + ((side == SIDE_ASK) ? -1 : 1) * $urandom_range(2 * WIN_TICKS, 1);
    end
    if (offset < 0) begin
      offset = 0;
    end
    if (offset >= int'(RANGE_TICKS)) begin
      offset = int'(RANGE_TICKS) - 1;
    end
    return offset;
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
      // An engine slot with no side work must leave the side alone even with a stray level
      // operation
`ifdef SIDE_WITH_LEVEL
      push_slot(SLOT_ENGINE, EV_ADD, book_id, side, 0, 1'b1, 5, 1'b1, 1'b0);
`else
      push_slot(SLOT_ENGINE, EV_ADD, book_id, side, 0, 1'b1, 5, 1'b1, 1'b1);
`endif
    end else if (choice < 11) begin
      push_slot(SLOT_EVENT, EV_CANCEL, book_id, side, 0, 1'b0, 0, 1'b0, 1'b0);
    end else if (choice < 50 || offset < 0) begin
      push_add(book_id, side, new_offset(book_id, side), $urandom_range(1000, 1));
    end else if (choice < 75) begin
      push_remove(book_id, side, offset);
    end else if (choice < 94) begin
      push_reduce(book_id, side, offset);
    end else if (choice < 95) begin
      // A rejected REPLACE changes no level in either slot
      push_slot(SLOT_EVENT, EV_REPLACE, book_id, side, 0, 1'b0, 0, 1'b0, 1'b0);
      push_slot(SLOT_REPLACE_ADD, EV_REPLACE, book_id, side, 0, 1'b1, 0, 1'b0, 1'b0);
    end else begin
      push_replace(book_id, side, offset, new_offset(book_id, side), $urandom_range(500, 1));
    end
  endtask

  // Engine slot of the testbench's recentering or pull engine
  function automatic tb_slot_t engine_slot(input int book_id, input int side);
    tb_slot_t entry;
    entry               = blank_slot();
    entry.slot.valid    = 1'b1;
    entry.slot.kind     = SLOT_ENGINE;
    entry.slot.engine   = ENG_RECENTER0;
    entry.slot.eng.book = BOOK_W'(book_id);
    entry.slot.eng.side = 1'(side);
    return entry;
  endfunction

  // Bitmap of the levels inside a window, by ring position
  function automatic logic [WIN_TICKS-1:0] window_bits(input int side, input int book_id,
                                                       input int win);
    logic [WIN_TICKS-1:0] bits;
    int                   offset;
    logic                 more;
    bits = '0;
    more = store[side][book_id].first(offset);
    while (more) begin
      if (offset >= win * int'(BUCKET_TICKS)
          && offset < win * int'(BUCKET_TICKS) + int'(WIN_TICKS)) begin
        bits[offset%int'(WIN_TICKS)] = 1'b1;
      end
      more = store[side][book_id].next(offset);
    end
    return bits;
  endfunction

  // Any slot of a book in flight other than engine slots
  function automatic logic book_busy(input int book_id);
    for (int n = 1; n <= int'(STAGES); n++) begin
      if (stage[n].slot.valid && stage[n].slot.kind != SLOT_ENGINE
          && int'(stage[n].slot.book) == book_id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Any engine slot of a book queued or in flight
  function automatic logic engine_pending(input int book_id);
    foreach (engine_queue[k]) begin
      if (int'(engine_queue[k].slot.eng.book) == book_id) begin
        return 1'b1;
      end
    end
    for (int n = 1; n <= int'(STAGES); n++) begin
      if (stage[n].slot.valid && stage[n].slot.kind == SLOT_ENGINE
          && int'(stage[n].slot.eng.book) == book_id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Start the engine work of a quiet book: read both sides, then write each side that needs a
  // new window
  task automatic start_recenter(input int book_id);
    tb_slot_t       entry;
    logic     [2:0] need;
    int             target;
    entry = engine_slot(book_id, 0);
    entry.slot.eng.side_re = 1'b1;
    engine_queue.push_back(entry);
    for (int side = 0; side < 2; side++) begin
      need = need_of(side, book_id, window[side][book_id]);
      if (need != '0) begin
        if (need[2]) begin
          target = placed(side, best_of(store[side][book_id], side));
        end else if (need[1]) begin
          target = window[side][book_id] + 1;
        end else begin
          target = window[side][book_id] - 1;
        end
        entry = engine_slot(book_id, side);
        entry.slot.eng.side_we = 1'b1;
        entry.new_window = target;
        entry.new_bitmap = window_bits(side, book_id, target);
        engine_queue.push_back(entry);
        recenters++;
      end
    end
    rc_state[book_id]   = RC_RUN;
    rc_release[book_id] = int'(cycles) + int'(STAGES) + 4;
  endtask

  // Move the engines of the testbench along: start a quiet book, release a finished one, and
  // issue pulls that are due
  task automatic run_engines();
    for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
      if (rc_state[book_id] == RC_WAIT_QUIET && !book_busy(
              book_id
          ) && !engine_pending(
              book_id
          ) && !pull[0][book_id].active && !pull[1][book_id].active) begin
        start_recenter(book_id);
      end else if (rc_state[book_id] == RC_RUN && int'(cycles) >= rc_release[book_id]
                   && !engine_pending(
              book_id
          )) begin
        while (parked_slots[book_id].size() != 0) begin
          queue.push_front(parked_slots[book_id].pop_back());
        end
        rc_state[book_id] = rc_again[book_id] ? RC_WAIT_QUIET : RC_IDLE;
        rc_again[book_id] = 1'b0;
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
        if (pull[side][book_id].active && !pull[side][book_id].issued
            && int'(cycles) >= pull[side][book_id].due && rc_state[book_id] != RC_RUN) begin
          tb_slot_t entry;
          entry = engine_slot(book_id, side);
          entry.slot.engine = ENG_FAR_PULL;
          entry.slot.eng.pull_merge = 1'b1;
          engine_queue.push_back(entry);
          pull[side][book_id].issued = 1'b1;

          // Remove the best level a set number of slots behind this merge
          if (book_id == merge_follow_book) begin
            push_idle(merge_follow_gap - 1);
            push_remove(book_id, side, planned_level(book_id, side, 0));
            merge_follow_book = -1;
          end
        end
      end
    end
  endtask

  // Far levels of a side past an offset, best first, as the pull engine presents them
  function automatic gob_pulled_t [PULL_LEVELS-1:0] pulled_levels(input int side, input int book_id,
                                                                  input int from, input int limit);
    gob_pulled_t [PULL_LEVELS-1:0] levels;
    int                            count;
    int                            offset;
    logic                          more;
    levels = '0;
    count  = 0;
    if (side == SIDE_ASK) begin
      more = store[side][book_id].first(offset);
    end else begin
      more = store[side][book_id].last(offset);
    end
    while (more && count < limit) begin
      if (better(side, from, offset) && !in_window_of(side, book_id, offset)) begin
        levels[count].valid  = 1'b1;
        levels[count].offset = OFFSET_W'(offset);
        levels[count].value  = store[side][book_id][offset];
        count++;
      end
      if (side == SIDE_ASK) begin
        more = store[side][book_id].next(offset);
      end else begin
        more = store[side][book_id].prev(offset);
      end
    end
    return levels;
  endfunction

  // Levels of a window past an offset, best first, as a recentering engine's release fill
  // presents them
  function automatic gob_pulled_t [PULL_LEVELS-1:0] window_levels_past(
      input int side, input int book_id, input int from, input int win);
    gob_pulled_t [PULL_LEVELS-1:0] levels;
    int                            count;
    int                            offset;
    logic                          more;
    levels = '0;
    count  = 0;
    if (side == SIDE_ASK) begin
      more = store[side][book_id].first(offset);
    end else begin
      more = store[side][book_id].last(offset);
    end
    while (more && count < int'(PULL_LEVELS)) begin
      if (better(
              side, from, offset
          ) && offset >= win * int'(BUCKET_TICKS) &&
              offset < win * int'(BUCKET_TICKS) + int'(WIN_TICKS)) begin
        levels[count].valid  = 1'b1;
        levels[count].offset = OFFSET_W'(offset);
        levels[count].value  = store[side][book_id][offset];
        count++;
      end
      if (side == SIDE_ASK) begin
        more = store[side][book_id].next(offset);
      end else begin
        more = store[side][book_id].prev(offset);
      end
    end
    return levels;
  endfunction

  // Compare the level store's result and the far decision with the model
  task automatic check_level();
    tb_slot_t   entry;
    gob_level_t expected_old;
    logic       expected_far;
    int         side;
    int         book_id;
    entry = stage[11];
    side = int'(entry.slot.side);
    book_id = int'(entry.slot.book);
    if (entry.slot.valid && entry.slot.tracked && entry.slot.lvl_valid
        && entry.slot.kind != SLOT_ENGINE) begin
      expected_old = level_at(store[side][book_id], int'(entry.slot.offset));
      if (!level_bus.valid || level_bus.old_level !== expected_old
          || level_bus.new_level !== planned_step(
              expected_old, entry.slot
          )) begin
        report($sformatf("level result %p, expected old %p", level_bus.old_level, expected_old));
      end
      expected_far = FAR_LEVELS && store[side][book_id].size() != 0 &&
          !in_window_of(side, book_id, int'(entry.slot.offset));
      far_slots += expected_far ? 1 : 0;
      if (win_bus.in_far !== expected_far) begin
        report($sformatf(
               "book %0d side %0d offset %0d: in_far %b, expected %b",
               book_id,
               side,
               entry.slot.offset,
               win_bus.in_far,
               expected_far
               ));
      end
      if (expected_far ? !entry.rd_far : !entry.rd_level) begin
        report($sformatf(
               "book %0d side %0d offset %0d: read level %b far %b at S7, far %b",
               book_id,
               side,
               entry.slot.offset,
               entry.rd_level,
               entry.rd_far,
               expected_far
               ));
      end
    end else if (win_bus.in_far !== 1'b0) begin
      report("in_far without a level operation");
    end
  endtask

  // Check the state that an engine reads at S6
  task automatic check_s6();
    tb_slot_t entry;
    logic     expected;
    entry    = stage[6];
    expected = entry.slot.valid && entry.slot.kind == SLOT_ENGINE && entry.slot.eng.side_re;
    if (rc_bus.st_valid !== expected) begin
      report($sformatf("st_valid %b, expected %b", rc_bus.st_valid, expected));
    end
    if (!expected) begin
      return;
    end
    state_reads++;
    for (int side = 0; side < 2; side++) begin
      int                   book_id;
      int                   best;
      logic [WIN_TICKS-1:0] bits;
      book_id = int'(entry.slot.eng.book);
      fill_from[side][book_id] = rc_bus.st_tail_valid[side] ? int'(rc_bus.st_tail[side])
                                                            : ((side == SIDE_ASK) ? 0 :
                                                               int'(RANGE_TICKS) - 1);
      best = best_of(store[side][book_id], side);
      bits = window_bits(side, book_id, window[side][book_id]);
      if (int'(rc_bus.st_win_bucket[side]) != window[side][book_id]
          || rc_bus.st_bitmap[side][WIN_TICKS-1:0] !== bits
          || rc_bus.st_best_valid[side] !== (best >= 0)
          || rc_bus.st_tail_valid[side] !== (best >= 0)) begin
        report($sformatf(
               "book %0d side %0d: state window %0d valid %b, expected %0d %b",
               book_id,
               side,
               rc_bus.st_win_bucket[side],
               rc_bus.st_best_valid[side],
               window[side][book_id],
               best >= 0
               ));
      end
      for (int word = 0; word < int'(BM_WORDS); word++) begin
        if (rc_bus.st_bitmap[side][WIN_TICKS+word] !== |bits[word*BM_WORD_W+:BM_WORD_W]) begin
          report($sformatf("book %0d side %0d: summary bit %0d", book_id, side, word));
        end
      end
      if (best >= 0 && (int'(rc_bus.st_best[side]) != best || !store[side][book_id].exists(
              int'(rc_bus.st_tail[side])
          ) || better(
              side, int'(rc_bus.st_tail[side]), best
          ))) begin
        report($sformatf(
               "book %0d side %0d: best %0d tail %0d, expected best %0d",
               book_id,
               side,
               rc_bus.st_best[side],
               rc_bus.st_tail[side],
               best
               ));
      end
    end
  endtask

  // Apply the S11 slot to the model, and form what S12 must show
  task automatic retire_s11();
    tb_slot_t         entry;
    gob_view_t        view_before;
    gob_level_t       level;
    int               side;
    int               book_id;
    int               offset;
    logic       [1:0] mask;
    logic       [2:0] need_before;
    logic       [2:0] need_after;
    logic             active;
    logic             was_empty;
    entry   = stage[11];
    side    = int'(entry.slot.side);
    book_id = int'(entry.slot.book);
    offset  = int'(entry.slot.offset);
    active  = entry.slot.valid && entry.slot.tracked && entry.slot.kind != SLOT_ENGINE;
    mask    = '0;
    if (active && entry.slot.lvl_valid) begin
      view_before = ref_view(side, book_id);
      need_before = need_of(side, book_id, window[side][book_id]);
      was_empty   = store[side][book_id].size() == 0;
      level       = planned_step(level_at(store[side][book_id], offset), entry.slot);
      if (level.count == '0) begin
        store[side][book_id].delete(offset);
      end else begin
        store[side][book_id][offset] = level;
        if (FAR_LEVELS && was_empty) begin
          window[side][book_id] = placed(side, offset);
        end
      end
      mask[side] = view_before != ref_view(side, book_id);
      need_after = need_of(side, book_id, window[side][book_id]);
      stage[11].trig = FAR_LEVELS && need_after != '0 && need_after != need_before;
      stage[11].trig_jump = need_after[2];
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
    end else if (entry.slot.valid) begin
      replace_pending_valid = 1'b0;
    end
    // A book that publishes nothing owes the change to its next update of the side
    if (entry.state == ST_BUILDING) begin
      for (int owed_side = 0; owed_side < 2; owed_side++) begin
        owed[owed_side][book_id] |= mask[owed_side];
      end
      mask = '0;
    end

    // Engine work on the model
    if (entry.slot.valid && entry.slot.kind == SLOT_ENGINE) begin
      side    = int'(entry.slot.eng.side);
      book_id = int'(entry.slot.eng.book);
      if (entry.slot.eng.side_we) begin
        window[side][book_id] = entry.new_window;
        need_after = need_of(side, book_id, window[side][book_id]);
        stage[11].trig = FAR_LEVELS && need_after != '0;
        stage[11].trig_jump = need_after[2];
      end
      if (entry.slot.eng.side_zero) begin
        for (int zero_side = 0; zero_side < 2; zero_side++) begin
          store[zero_side][book_id].delete();
          window[zero_side][book_id] = 0;
          owed[zero_side][book_id]   = 1'b0;
        end
      end
    end
    stage[11].mask = active ? mask : 2'b00;
    if (active) begin
      stage[11].view[0] = ref_view(0, book_id);
      stage[11].view[1] = ref_view(1, book_id);
    end
    if (entry.slot.valid && entry.slot.kind == SLOT_ENGINE && entry.slot.eng.pull_merge) begin
      stage[11].view[side]   = ref_view(side, book_id);
      stage[11].view[1-side] = ref_view(1 - side, book_id);
    end
  endtask

  // Compare the S12 outputs with the reference
  task automatic check_s12();
    tb_slot_t       entry;
    logic           merge;
    int             book_id;
    logic     [1:0] got;
    entry   = stage[12];
    merge   = entry.slot.valid && entry.slot.kind == SLOT_ENGINE && entry.slot.eng.pull_merge;
    book_id = int'((entry.slot.kind == SLOT_ENGINE) ? entry.slot.eng.book : entry.slot.book);
    got     = view_bus.valid ? view_bus.side_mask : 2'b00;
    if (view_bus.valid !== (view_bus.side_mask != 2'b00) || $isunknown(view_bus.side_mask)) begin
      report("view valid does not match its mask");
    end

    // Held views: only with a pull asked for in the same cycle and levels to show
    if (rc_bus.pull_wait === 1'b1) begin
      int side;
      side = int'(rc_bus.pull_side);
      holds++;
      if (book_id == hold_free_book && all_in_window(side, book_id)) begin
        report($sformatf(
               "book %0d side %0d: view held with every level in the window", book_id, side));
      end
      if (rc_bus.pull_req !== 1'b1 || int'(rc_bus.pull_book) != book_id
          || store[side][book_id].size() == 0
          || (!entry.mask[side] && !owed[side][book_id] && !(merge && entry.held))) begin
        report($sformatf(
               "book %0d side %0d: view held with no far levels to wait for", book_id, side));
      end
      owed[side][book_id] = 1'b1;
    end
    if (rc_bus.pull_second_req === 1'b1) begin
      int side;
      side = 1 - int'(rc_bus.pull_side);
      if (rc_bus.pull_wait !== 1'b1 || store[side][book_id].size() == 0
          || (!entry.mask[side] && !owed[side][book_id])) begin
        report($sformatf(
               "book %0d side %0d: second view held with no far levels to wait for", book_id, side
               ));
      end
      owed[side][book_id] = 1'b1;
    end
    for (int side = 0; side < 2; side++) begin
      logic waited;
      waited = (rc_bus.pull_wait === 1'b1 && int'(rc_bus.pull_side) == side)
            || (rc_bus.pull_second_req === 1'b1 && int'(rc_bus.pull_side) != side);
      if (got[side]) begin
        checked_views++;
        if (view_bus.view[side] !== entry.view[side]) begin
          report($sformatf(
                 "book %0d side %0d: view %p, expected %p",
                 book_id,
                 side,
                 view_bus.view[side],
                 entry.view[side]
                 ));
        end
        if (!entry.mask[side] && !owed[side][book_id] && !merge) begin
          report($sformatf("book %0d side %0d: published with no change", book_id, side));
        end

        // A merge publishes only a view still owed. The pull engine forgets the hold of a side
        // once it is published, but a merge already in S11 took its hold a cycle before.
        if (merge && !entry.mask[side] && !owed[side][book_id]
            && published_cycle[side][book_id] + 1 != cycles) begin
          report($sformatf(
                 "book %0d side %0d: merge published a view already published", book_id, side));
        end
        published_cycle[side][book_id] = cycles;
        if (pull[side][book_id].active) begin
          pull[side][book_id].held = 1'b0;
        end
        owed[side][book_id] = 1'b0;
      end else if (entry.mask[side] && !waited && !owed[side][book_id]) begin
        report($sformatf("book %0d side %0d: change not published", book_id, side));
      end else if (merge && entry.held && int'(entry.slot.eng.side) == side && !waited
                   && entry.state != ST_BUILDING) begin
        report($sformatf("book %0d side %0d: held view not published by its merge", book_id, side));
      end
    end
    if (got != 2'b00) begin
      published++;
      if (int'(view_bus.book) != book_id || view_bus.state !== entry.state
          || (!merge && (view_bus.seq !== entry.slot.evt.seq
                         || view_bus.locate !== entry.slot.evt.locate))
          || (merge && (view_bus.seq !== entry.merge_seq || view_bus.locate !== entry.merge_locate
                        || view_bus.timestamp !== entry.merge_timestamp))) begin
        report($sformatf(
               "header book %0d seq %0d state %0d", view_bus.book, view_bus.seq, view_bus.state));
      end
    end
    if (stat_bus.pull_late !== (rc_bus.pull_wait === 1'b1 && !merge)) begin
      report("pull_late does not follow the held views");
    end

    // Recenter triggers
    if (rc_bus.trig !== entry.trig || (entry.trig && (rc_bus.trig_jump !== entry.trig_jump
        || int'(rc_bus.trig_book) != book_id
        || int'(rc_bus.trig_side) != int'((entry.slot.kind == SLOT_ENGINE) ? entry.slot.eng.side
                                                                            : entry.slot.side)))) begin
      report($sformatf(
             "book %0d: trigger %b jump %b, expected %b %b",
             book_id,
             rc_bus.trig,
             rc_bus.trig_jump,
             entry.trig,
             entry.trig_jump
             ));
    end
    if (rc_bus.trig === 1'b1) begin
      triggers++;
      if (book_id == trigger_wait_book && rc_state[book_id] == RC_IDLE) begin
        rc_again[book_id] = 1'b1;
      end else if (rc_state[book_id] == RC_IDLE) begin
        rc_state[book_id] = RC_WAIT_QUIET;
      end else if (rc_state[book_id] == RC_RUN) begin
        rc_again[book_id] = 1'b1;
      end
    end

    // Far pulls: the tail is a level of the side, and a pull starts once
    if (rc_bus.pull_req === 1'b1) begin
      int side;
      side = int'(rc_bus.pull_side);
      if (!FAR_LEVELS || int'(rc_bus.pull_book) != book_id || !(store[side][book_id].exists(
              int'(rc_bus.pull_from)
          ) || int'(rc_bus.pull_from) == ((side == SIDE_ASK) ? 0 : int'(RANGE_TICKS) - 1))) begin
        report($sformatf(
               "book %0d side %0d: pull from %0d is not a level", book_id, side, rc_bus.pull_from));
      end
      if (!pull[side][book_id].active) begin
        pull[side][book_id].active = 1'b1;
        pull[side][book_id].issued = 1'b0;
        pull[side][book_id].held   = 1'b0;
        pull[side][book_id].from   = int'(rc_bus.pull_from);
        pull[side][book_id].due    = int'(cycles) + int'(pull_delay) + $urandom_range(24, 1);
      end
      if (rc_bus.pull_wait === 1'b1) begin
        pull[side][book_id].held = 1'b1;
      end
    end
    if (rc_bus.pull_second_req === 1'b1) begin
      int side;
      side = 1 - int'(rc_bus.pull_side);
      if (!store[side][book_id].exists(
              int'(rc_bus.pull_second_from)
          ) && int'(rc_bus.pull_second_from) !=
              ((side == SIDE_ASK) ? 0 : int'(RANGE_TICKS) - 1)) begin
        report($sformatf(
               "book %0d side %0d: second pull from %0d is not a level",
               book_id,
               side,
               rc_bus.pull_second_from
               ));
      end
      if (!pull[side][book_id].active) begin
        pull[side][book_id].active    = 1'b1;
        pull[side][book_id].issued    = 1'b0;
        pull[side][book_id].from      = int'(rc_bus.pull_second_from);
        pull[side][book_id].due       = int'(cycles) + int'(pull_delay) + $urandom_range(24, 1);
        pull[side][book_id].locate    = entry.slot.evt.locate;
        pull[side][book_id].seq       = entry.slot.evt.seq;
        pull[side][book_id].timestamp = entry.slot.evt.timestamp;
      end
      pull[side][book_id].held = 1'b1;
    end
    for (int side = 0; side < 2; side++) begin
      if (pull[side][book_id].active && entry.slot.valid && entry.slot.kind != SLOT_ENGINE
          && entry.slot.tracked && int'(entry.slot.side) == side) begin
        pull[side][book_id].locate    = entry.slot.evt.locate;
        pull[side][book_id].seq       = entry.slot.evt.seq;
        pull[side][book_id].timestamp = entry.slot.evt.timestamp;
      end
    end
  endtask

  // Snapshot the refill row asked for in S8, before the S11 write of this cycle
  task automatic capture_refill();
    logic [LVL_ROW_W-1:0] row;
    row = '0;
    if (refill_bus.req) begin
      for (int lane = 0; lane < int'(LVL_PER_ROW); lane++) begin
        row[lane*LEVEL_W+:LEVEL_W] = level_at(
            store[refill_bus.side][refill_bus.book],
            offset_at_ring(
                refill_bus.side, refill_bus.book, int'(refill_bus.rrow) * LVL_PER_ROW + lane)
        );
      end
    end
    refill_row_d2 = refill_row_d1;
    refill_row_d1 = row;
  endtask

  // Issue the next slot: the second slot of a REPLACE right after its first, then engine slots,
  // then the input skipping parked books
  function automatic tb_slot_t issue();
    tb_slot_t entry;
    if (queue.size() != 0 && queue[0].slot.kind == SLOT_REPLACE_ADD && stage[1].slot.valid
        && stage[1].slot.kind == SLOT_EVENT && stage[1].slot.evt.etype == EV_REPLACE) begin
      return queue.pop_front();
    end
    if (engine_queue.size() != 0) begin
      return engine_queue.pop_front();
    end
    while (queue.size() != 0) begin
      entry = queue[0];
      if (entry.slot.valid && entry.slot.kind != SLOT_ENGINE
          && rc_state[int'(entry.slot.book)] != RC_IDLE) begin
        parked_slots[int'(entry.slot.book)].push_back(queue.pop_front());
      end else begin
        return queue.pop_front();
      end
    end
    return blank_slot();
  endfunction

  // Drive the stage registers and what the other units would return
  task automatic drive_stages();
    tb_slot_t entry;
    for (int n = STAGES; n > 1; n--) begin
      stage[n] = stage[n-1];
    end
    stage[1] = issue();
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
    level_bus.old_level =
        level_at(store[entry.slot.side][entry.slot.book], int'(entry.slot.offset));
    level_bus.new_level = planned_step(level_bus.old_level, entry.slot);
    level_bus.overflow = 1'b0;
    level_bus.far_full = 1'b0;
    refill_bus.data = refill_row_d2;
`endif
    book_bus.base                = base[stage[5].slot.book];
    bookst_bus.state_s12         = stage[12].state;
    bookst_bus.state_changed_s12 = stage[12].state_changed;
    bookst_bus.quiet_s12         = stage[12].state == ST_BUILDING;

    // Present a pull's far levels at S11, as the model holds them there
    rc_bus.merge_level           = '0;
    rc_bus.merge_from            = '0;
    rc_bus.merge_held            = 1'b0;
    rc_bus.merge_fill            = 1'b0;
    rc_bus.merge_locate          = '0;
    rc_bus.merge_seq             = '0;
    rc_bus.merge_timestamp       = '0;
    if (entry.slot.valid && entry.slot.kind == SLOT_ENGINE && entry.slot.eng.pull_merge) begin
      int side;
      int book_id;
      side = int'(entry.slot.eng.side);
      book_id = int'(entry.slot.eng.book);
      rc_bus.merge_level = pulled_levels(
          side,
          book_id,
          pull[side][book_id].from,
          ($urandom_range(
              3
          ) == 0) ? $urandom_range(
              PULL_LEVELS, 1) : PULL_LEVELS
      );
      rc_bus.merge_from = OFFSET_W'(pull[side][book_id].from);
      rc_bus.merge_held = pull[side][book_id].held;
      rc_bus.merge_locate = pull[side][book_id].locate;
      rc_bus.merge_seq = pull[side][book_id].seq;
      rc_bus.merge_timestamp = pull[side][book_id].timestamp;
      stage[11].held = pull[side][book_id].held;
      stage[11].merge_locate = pull[side][book_id].locate;
      stage[11].merge_seq = pull[side][book_id].seq;
      stage[11].merge_timestamp = pull[side][book_id].timestamp;
      stage[11].state = ST_LIVE;
      pull[side][book_id].active = 1'b0;
      merges++;
    end

    // Present the release fill of a window write at S11: the levels of the new window past the
    // cache tail that the engine read at S6
    if (FAR_LEVELS && entry.slot.valid && entry.slot.kind == SLOT_ENGINE && entry.slot.eng.side_we)
        begin
      int side;
      int book_id;
      side = int'(entry.slot.eng.side);
      book_id = int'(entry.slot.eng.book);
      rc_bus.merge_fill = 1'b1;
      rc_bus.merge_from = OFFSET_W'(fill_from[side][book_id]);
      rc_bus.merge_level =
          window_levels_past(side, book_id, fill_from[side][book_id], entry.new_window);
      release_fills++;
    end

    // Present an engine's window write at S12
    rc_bus.wr_win_bucket = '0;
    rc_bus.wr_bitmap     = '0;
    if (stage[12].slot.valid && stage[12].slot.kind == SLOT_ENGINE && stage[12].slot.eng.side_we) begin
      rc_bus.wr_win_bucket = WIN_POS_W'(stage[12].new_window);
      rc_bus.wr_bitmap[WIN_TICKS-1:0] = stage[12].new_bitmap;
    end
  endtask

  // Run the queue through the pipeline
  task automatic one_cycle();
    @(posedge clk);
    check_above_hold();
    check_s12();
    check_s6();
    check_level();
    stage[7].rd_level = win_bus.rd_level;
    stage[7].rd_far   = win_bus.rd_far;
    capture_refill();
    retire_s11();
    run_engines();
    @(negedge clk);
    drive_stages();
  endtask

  function automatic logic engines_busy();
    for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
      if (rc_state[book_id] != RC_IDLE) begin
        return 1'b1;
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
        if (pull[side][book_id].active) begin
          return 1'b1;
        end
      end
    end
    return engine_queue.size() != 0;
  endfunction

  task automatic run_queue();
    int quiet;
    quiet = 0;
    while (quiet < int'(STAGES) + 2) begin
      one_cycle();
      quiet = (queue.size() == 0 && !engines_busy() && !stage[1].slot.valid) ? quiet + 1 : 0;
    end
  endtask

  // Clear every model after reset
  task automatic clear_models();
    for (int side = 0; side < 2; side++) begin
      for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
        store[side][book_id].delete();
        planned[side][book_id].delete();
        window[side][book_id] = 0;
        owed[side][book_id] = 1'b0;
        pull[side][book_id] = '{default: '0};
        published_cycle[side][book_id] = 0;
      end
    end
    for (int book_id = 0; book_id < int'(NUM_BOOKS); book_id++) begin
      rc_state[book_id]   = RC_IDLE;
      rc_again[book_id]   = 1'b0;
      rc_release[book_id] = 0;
      parked_slots[book_id].delete();
    end
    engine_queue.delete();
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

  // Clear a book as a CLEAR's engine slot does, once its slots have drained
  task automatic clear_book(input int book_id);
    tb_slot_t entry;
    run_queue();
    entry = engine_slot(book_id, $urandom_range(1));
    entry.slot.engine = ENG_SNAP;
    entry.slot.eng.side_zero = 1'b1;
    engine_queue.push_back(entry);
    for (int side = 0; side < 2; side++) begin
      planned[side][book_id].delete();
    end
    run_queue();
  endtask

  // Queue a slot that zeroes both sides of a book among the events, as a CLEAR does
  task automatic push_zero(input int book_id, input logic side);
    tb_slot_t entry;
    entry = engine_slot(book_id, int'(side));
    entry.slot.engine = ENG_SNAP;
    entry.slot.eng.side_zero = 1'b1;
    queue.push_back(entry);
    for (int zero_side = 0; zero_side < 2; zero_side++) begin
      planned[zero_side][book_id].delete();
    end
  endtask

  // Fill a side with single-order levels at a fixed spacing
  task automatic fill_side(input int book_id, input logic side, input int first, input int step,
                           input int levels);
    for (int k = 0; k < levels; k++) begin
      push_add(book_id, side, first + k * step, 10 + k);
    end
  endtask

  // Let the trigger held back for a book start its jump, and run it
  task automatic run_held_jump(input int book_id);
    trigger_wait_book = -1;
    if (rc_again[book_id]) begin
      rc_again[book_id] = 1'b0;
      rc_state[book_id] = RC_WAIT_QUIET;
    end
    scenario("the jump that waited");
  endtask

  task automatic scenario(input string name);
    $display("[%0t] scenario %s: %0d slots", $time, name, queue.size());
    run_queue();
    $display("[%0t] scenario %s done: %0d views checked, %0d errors", $time, name, checked_views,
             errors);
  endtask

  // Window-only scenarios, which the far build also runs
  task automatic window_scenarios();
    int best;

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

`ifndef SIDE_WITH_LEVEL
    // A zeroing slot between slots of both sides of its book, and right ahead of each side. The
    // level store of the other build is zeroed by the snapshot engine's own walk, so it runs here
    // only.
    fill_side(2, SIDE_ASK, 4, 3, 6);
    fill_side(2, SIDE_BID, 40, -3, 6);
    scenario("fill book 2 for a zeroing slot");
    push_add(2, SIDE_ASK, 5, 21);
    push_add(2, SIDE_BID, 38, 22);
    push_zero(2, SIDE_BID);
    push_add(2, SIDE_ASK, 8, 23);
    push_add(2, SIDE_BID, 35, 24);
    scenario("zeroing slot between both sides");
    push_add(2, SIDE_ASK, 11, 25);
    push_zero(2, SIDE_ASK);
    push_add(2, SIDE_ASK, 14, 26);
    push_add(2, SIDE_BID, 30, 27);
    push_zero(2, SIDE_ASK);
    push_add(2, SIDE_BID, 29, 28);
    push_add(2, SIDE_ASK, 17, 29);
    scenario("slots right behind a zeroing slot");
`endif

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

    // Dense bids from 143 down to 64, then five removals of the best back to back, the second
    // time after seven adds to the level at 70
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

    // A long run of removals of the best on one dense side, every slot right behind the last
    if (WIN_TICKS >= 256) begin
      fill_side(11, SIDE_ASK, 64, 1, 120);
      scenario("fill book 11 dense");
      hold_free_book = 11;
      for (int k = 0; k < 100; k++) begin
        push_remove(11, SIDE_ASK, planned_level(11, SIDE_ASK, 0));
      end
      scenario("a hundred removals of the best");
      hold_free_book = -1;
    end

    // Sparse sides whose next levels sit in different refill rows, drained at the top back to
    // back and refilled behind the tail. Every level stays in the window, so no view may wait.
    sparse_refill_scenarios((NUM_BOOKS > 13) ? 13 : 2);

    // Bursts that push cached levels out just ahead of removals of the best
    if (WIN_TICKS >= 256 && NUM_BOOKS > 14) begin
      burst_drain_scenarios(14);
      complete_refill_scenarios(14);
    end

    // Sparse levels of two orders each, drained one order at a time back to back, so that only
    // every second removal empties its level
    if (NUM_BOOKS > 15) begin
      for (
          int spacing = 1; spacing <= int'(LVL_PER_ROW) + 1; spacing += int'(LVL_PER_ROW) / 2
      ) begin
        hold_free_book = -1;
        drain_book(15);
        for (
            int k = 0; k * spacing < (FAR_LEVELS ? 3 * int'(BUCKET_TICKS) : int'(WIN_TICKS)); k++
        ) begin
          int top;
          top = FAR_LEVELS ? 3 * int'(BUCKET_TICKS) - 1 : int'(WIN_TICKS) - 1;
          push_add(15, SIDE_BID, top - k * spacing, 10);
          push_add(15, SIDE_BID, top - k * spacing, 5);
          if (k % 3 == 0) begin
            push_add(15, SIDE_BID, top - k * spacing, 4);
          end
        end
        scenario($sformatf("fill bids of several orders every %0d ticks", spacing));
        hold_free_book = 15;
        while (planned_levels(
            15, SIDE_BID
        ) > 2) begin
          push_remove(15, SIDE_BID, planned_level(15, SIDE_BID, 0));
        end
        scenario($sformatf(
                 "bids of several orders every %0d ticks drained an order at a time", spacing));
        hold_free_book = -1;
      end
    end

    // Directed mixes behind the tail of a full cache
    if (WIN_TICKS >= 256 && NUM_BOOKS > 15) begin
      behind_tail_scenarios(15);
    end

    // Mixes of every kind of older slot at several level spacings
    if (NUM_BOOKS > 15) begin
      mix_scenarios(15, 1, 400);
      mix_scenarios(15, 3, 400);
      mix_scenarios(15, LVL_PER_ROW / 2 + 1, 400);
      mix_scenarios(15, LVL_PER_ROW, 600);
      mix_scenarios(15, LVL_PER_ROW + 1, 600);
      mix_scenarios(15, LVL_PER_ROW + 1, 800, 1'b1);
      mix_scenarios(15, 2, 800, 1'b1);
      for (int round = 0; round < 6; round++) begin
        mix_scenarios(15, LVL_PER_ROW + 1, 1500, 1'b1);
        mix_scenarios(15, LVL_PER_ROW / 2 + 1, 1500, 1'b1);
        mix_scenarios(15, 5, 1500, 1'b1);
      end
    end
  endtask

  // Free tick strictly between two offsets of a side and inside its allowed span, -1 if none
  function automatic int free_between(input int book_id, input logic side, input int one,
                                      input int other, input int low, input int high);
    int from;
    int to;
    int offset;
    from = ((one < other) ? one : other) + 1;
    to   = ((one < other) ? other : one) - 1;
    if (from < low) begin
      from = low;
    end
    if (to > high) begin
      to = high;
    end
    if (from > to) begin
      return -1;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      offset = $urandom_range(to, from);
      if (!planned[side][book_id].exists(offset)) begin
        return offset;
      end
    end
    return -1;
  endfunction

  // Back-to-back mixes of the slots that move a cache and its refill: removals of cached levels,
  // of the cache tail and of the levels past it, new levels ahead of the tail, just past it and
  // deep behind it, updates, partial removals, both halves of a REPLACE and slots of the other
  // side. Every level stays inside the window, so no view may wait.
  task automatic mix_scenarios(input int book_id, input int spacing, input int bursts,
                               input logic focus = 1'b0);
    int low[2];
    int high[2];
    int best_bid;
    low[SIDE_BID]  = 0;
    high[SIDE_BID] = 3 * int'(BUCKET_TICKS) - 1;
    low[SIDE_ASK]  = int'(BUCKET_TICKS);
    high[SIDE_ASK] = int'(WIN_TICKS) - 1;
    hold_free_book = -1;
    drain_book(book_id);
    best_bid = high[SIDE_BID];
    fill_side(book_id, SIDE_BID, best_bid, -spacing, (best_bid - low[SIDE_BID]) / spacing + 1);
    fill_side(book_id, SIDE_ASK, low[SIDE_ASK], spacing,
              (high[SIDE_ASK] - low[SIDE_ASK]) / spacing + 1);
    scenario($sformatf("fill for slot mixes every %0d ticks", spacing));
    hold_free_book = book_id;
    for (int burst = 0; burst < bursts; burst++) begin
      logic side;
      side = 1'($urandom_range(1));

      // Keep the side deep enough, and its best inside the inner buckets
      while (planned_levels(
          book_id, side
      ) < 14) begin
        int deep;
        int offset;
        deep = planned_level(book_id, side, planned_levels(book_id, side) - 1);
        offset = free_between(book_id, side, deep, (side == SIDE_ASK) ? high[side] + 1 : -1,
                              low[side], high[side]);
        if (offset < 0) begin
          offset =
              free_between(book_id, side, low[side] - 1, high[side] + 1, low[side], high[side]);
        end
        if (offset < 0) begin
          break;
        end
        push_add(book_id, side, offset, $urandom_range(40, 1));
      end
      repeat ($urandom_range(
          7, 3
      )) begin
        int choice;
        int offset;
        choice = $urandom_range(12);
        if (focus) begin
          int focused[$];
          focused = '{0, 0, 0, 0, 2, 3, 3, 5, 6, 6, 7, 8, 8, 8, 10, 11};
          choice  = focused[$urandom_range(focused.size()-1)];
        end
        case (choice)
          0: push_remove(book_id, side, planned_level(book_id, side, 0));
          1: push_remove(book_id, side, planned_level(book_id, side, $urandom_range(6, 1)));
          2: push_remove(book_id, side, planned_level(book_id, side, 7));
          3: push_remove(book_id, side, planned_level(book_id, side, 8));
          4: push_remove(book_id, side, planned_level(book_id, side, $urandom_range(12, 9)));
          5, 6, 7: begin
            int nth;
            nth = (choice == 5) ? $urandom_range(7) : (choice == 6) ? 8 : $urandom_range(13, 9);
            offset = free_between(
                book_id,
                side,
                planned_level(
                    book_id, side, nth - 1
                ),
                planned_level(
                    book_id, side, nth
                ),
                low[side],
                high[side]
            );
            if (nth == 0) begin
              offset = free_between(
                  book_id,
                  side,
                  planned_level(
                      book_id, side, 0
                  ),
                  planned_level(
                      book_id, side, 0
                  ) + ((side == SIDE_ASK) ? -spacing : spacing),
                  low[side],
                  high[side]
              );
            end
            if (offset >= 0) begin
              push_add(book_id, side, offset, $urandom_range(40, 1));
            end
          end
          8: push_add(book_id, side, planned_level(book_id, side, $urandom_range(9)), 3);
          9: push_reduce(book_id, side, planned_level(book_id, side, $urandom_range(9)));
          10: begin
            offset =
                free_between(book_id, side, low[side] - 1, high[side] + 1, low[side], high[side]);
            if (offset >= 0) begin
              push_replace(book_id, side, planned_level(book_id, side, $urandom_range(9)), offset,
                           $urandom_range(40, 1));
            end
          end
          11: push_reduce(book_id, !side, planned_level(book_id, !side, $urandom_range(9)));
          default: push_remove(book_id, side, planned_level(book_id, side, $urandom_range(1)));
        endcase
      end
      if (!focus && $urandom_range(3) == 0) begin
        push_idle($urandom_range(6, 1));
      end
    end
    scenario($sformatf("slot mixes every %0d ticks", spacing));
    hold_free_book = -1;
  endtask

  // New level just past the nth level of a side, before the next one
  task automatic push_after(input int book_id, input logic side, input int nth);
    int offset;
    offset = free_between(
        book_id,
        side,
        planned_level(
            book_id, side, nth
        ),
        planned_level(
            book_id, side, nth + 1
        ),
        0,
        int'(WIN_TICKS) - 1
    );
    if (offset >= 0) begin
      push_add(book_id, side, offset, 7);
    end
  endtask

  // Directed mixes on sparse bids, one level per refill row: several new levels behind a full
  // cache's tail, pushes out of it and removals of its tail, each right ahead of removals of the
  // best
  task automatic behind_tail_scenarios(input int book_id);
    string names[$];
    names = '{
        "two new levels behind the tail",
        "three new levels behind the tail",
        "push, new level behind, removals",
        "tail removed among removals",
        "new levels behind a tail being removed",
        "replace to behind the tail"
    };
    foreach (names[index]) begin
      hold_free_book = -1;
      drain_book(book_id);
      fill_side(book_id, SIDE_BID, 3 * int'(BUCKET_TICKS) - 1, -(LVL_PER_ROW + 1), 11);
      scenario("fill sparse bids");
      hold_free_book = book_id;
      case (index)
        0: begin
          push_after(book_id, SIDE_BID, 7);
          push_after(book_id, SIDE_BID, 8);
        end
        1: begin
          push_after(book_id, SIDE_BID, 7);
          push_after(book_id, SIDE_BID, 8);
          push_after(book_id, SIDE_BID, 9);
        end
        2: begin
          push_after(book_id, SIDE_BID, 2);
          push_after(book_id, SIDE_BID, 8);
        end
        3: begin
          push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 7));
          push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
          push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 6));
        end
        4: begin
          push_after(book_id, SIDE_BID, 7);
          push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 7));
          push_after(book_id, SIDE_BID, 7);
        end
        default: begin
          push_replace(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0), planned_level(
                       book_id, SIDE_BID, 7) - 3, 9);
          push_replace(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0), planned_level(
                       book_id, SIDE_BID, 8) - 3, 9);
        end
      endcase
      for (int k = 0; k < 7; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      scenario(names[index]);
    end
    hold_free_book = -1;
  endtask

  // Sparse sides with one level per refill row. New levels or REPLACE halves ahead of the tail
  // push cached levels out, and removals of the best right behind them need those levels back,
  // or a level written after the older slots read their rows. No view may wait.
  task automatic burst_drain_scenarios(input int book_id);
    int bids[$];
    hold_free_book = -1;
    drain_book(book_id);

    // Seven bids, then five new levels and two second orders, then six removals
    bids = '{175, 95, 79, 63, 47, 31, 15};
    foreach (bids[index]) begin
      push_add(book_id, SIDE_BID, bids[index], 10);
    end
    scenario("fill seven sparse bids");
    hold_free_book = book_id;
    bids = '{191, 79, 63, 111, 127, 143, 159};
    foreach (bids[index]) begin
      push_add(book_id, SIDE_BID, bids[index], 5);
    end
    bids = '{191, 175, 159};
    foreach (bids[index]) begin
      push_remove(book_id, SIDE_BID, bids[index]);
    end
    push_add(book_id, SIDE_BID, 95, 5);
    bids = '{143, 127, 111};
    foreach (bids[index]) begin
      push_remove(book_id, SIDE_BID, bids[index]);
    end
    scenario("adds ahead of the tail, then removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // Asks every 16 ticks from 16, two orders at 96, then REPLACEs across the tail and removals
    fill_side(book_id, SIDE_ASK, 16, 16, 9);
    push_add(book_id, SIDE_ASK, 96, 10);
    push_add(book_id, SIDE_ASK, 176, 10);
    scenario("fill sparse asks");
    hold_free_book = book_id;
    push_replace(book_id, SIDE_ASK, 16, 160, 10);
    push_replace(book_id, SIDE_ASK, 160, 0, 10);
    push_replace(book_id, SIDE_ASK, 144, 16, 10);
    push_replace(book_id, SIDE_ASK, 64, 144, 10);
    push_replace(book_id, SIDE_ASK, 80, 160, 10);
    for (int k = 0; k < 6; k++) begin
      push_remove(book_id, SIDE_ASK, planned_level(book_id, SIDE_ASK, 0));
    end
    push_add(book_id, SIDE_ASK, 48, 10);
    push_add(book_id, SIDE_ASK, 32, 10);
    scenario("REPLACEs across the tail, then removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // Bids every 17 ticks from 174, a level written behind the tail among the removals
    fill_side(book_id, SIDE_BID, 174, -17, 11);
    scenario("fill bids every 17 ticks");
    hold_free_book = book_id;
    push_replace(book_id, SIDE_BID, 38, 191, 20);
    push_remove(book_id, SIDE_BID, 191);
    push_replace(book_id, SIDE_BID, 174, 38, 30);
    for (int k = 0; k < 5; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    bids = '{106, 123, 140, 157};
    foreach (bids[index]) begin
      push_add(book_id, SIDE_BID, bids[index], 10);
    end
    scenario("a level written behind the tail among removals of the best");
    hold_free_book = -1;
  endtask

  // Mixes whose outcome a count of the older slots' levels cannot foresee: orders removed from
  // the uncached levels past the tail, a level emptied and added again at one tick, new levels
  // and pushes right ahead of a long run of removals of the best
  task automatic complete_refill_scenarios(input int book_id);
    hold_free_book = -1;
    drain_book(book_id);

    // Bids every 16 ticks, two orders at the first levels past the tail
    fill_side(book_id, SIDE_BID, 191, -16, 12);
    push_add(book_id, SIDE_BID, 63, 5);
    push_add(book_id, SIDE_BID, 47, 5);
    scenario("fill bids every 16 ticks with second orders past the tail");
    hold_free_book = book_id;
    push_remove(book_id, SIDE_BID, 63);
    push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    push_remove(book_id, SIDE_BID, 47);
    for (int k = 0; k < 5; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("orders removed past the tail among removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // A level emptied and added again right ahead of removals of the best
    fill_side(book_id, SIDE_BID, 191, -16, 12);
    scenario("fill bids every 16 ticks");
    hold_free_book = book_id;
    push_remove(book_id, SIDE_BID, 79);
    push_add(book_id, SIDE_BID, 79, 7);
    push_remove(book_id, SIDE_BID, 63);
    push_add(book_id, SIDE_BID, 63, 7);
    for (int k = 0; k < 6; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("levels emptied and added again at one tick among removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // Three orders on the seventh level, then twelve removals of the best in one run
    fill_side(book_id, SIDE_BID, 255, -16, 16);
    scenario("fill sixteen bids every 16 ticks");
    hold_free_book = book_id;
    for (int k = 0; k < 3; k++) begin
      push_add(book_id, SIDE_BID, 159, 3);
    end
    for (int k = 0; k < 3; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    push_add(book_id, SIDE_BID, 159, 3);
    for (int k = 0; k < 9; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("added orders, then a long run of removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // Three new levels ahead of the tail, then six removals of the best
    fill_side(book_id, SIDE_BID, 240, -16, 14);
    scenario("fill fourteen bids every 16 ticks");
    hold_free_book = book_id;
    push_add(book_id, SIDE_BID, 232, 4);
    push_add(book_id, SIDE_BID, 200, 4);
    push_add(book_id, SIDE_BID, 168, 4);
    for (int k = 0; k < 6; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("pushes out of a full cache, then removals of the best");
    hold_free_book = -1;
    drain_book(book_id);

    // New levels past the tail in rows nobody reads, then removals of the best
    fill_side(book_id, SIDE_BID, 240, -32, 8);
    push_add(book_id, SIDE_BID, 0, 4);
    scenario("fill eight bids every 32 ticks");
    hold_free_book = book_id;
    push_add(book_id, SIDE_BID, 8, 4);
    push_add(book_id, SIDE_BID, 4, 4);
    push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    push_add(book_id, SIDE_BID, 12, 4);
    for (int k = 0; k < 4; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("new levels past the tail among removals of the best");
    hold_free_book = -1;
    drain_book(book_id);
  endtask

  // Remove every level of a book. At the formal size other scenarios' books alias onto it, so
  // the plan is taken from the retired levels first.
  task automatic drain_book(input int book_id);
    run_queue();
    for (int side = 0; side < 2; side++) begin
      planned[side][book_id] = store[side][book_id];
      while (planned_levels(
          book_id, 1'(side)
      ) != 0) begin
        push_remove(book_id, 1'(side), planned_level(book_id, 1'(side), 0));
      end
    end
    scenario("drain book");
  endtask

  // Fill both sides at a spacing from the ends of a window at the book's base, the best bid in
  // bucket 2 and the best ask in bucket 1 so that a placed window is the same
  task automatic fill_sparse(input int book_id, input int spacing);
    int best_bid;
    best_bid = 3 * int'(BUCKET_TICKS) - 1;
    fill_side(book_id, SIDE_BID, best_bid, -spacing, best_bid / spacing + 1);
    fill_side(book_id, SIDE_ASK, int'(BUCKET_TICKS), spacing,
              (int'(WIN_TICKS) - int'(BUCKET_TICKS) - 1) / spacing + 1);
    scenario($sformatf("fill sparse every %0d ticks", spacing));
  endtask

  // New level behind the cache tail of a side, in a free tick between its 7th (or last) and 12th
  // levels
  function automatic int behind_tail(input int book_id, input logic side);
    int near;
    int deep;
    int offset;
    near = planned_level(
        book_id, side, (planned_levels(book_id, side) > 7) ? 6 : planned_levels(book_id, side) - 1);
    deep = planned_level(book_id, side, 11);
    if (near < 0) begin
      return -1;
    end
    if (deep < 0) begin
      deep = (side == SIDE_ASK) ? int'(WIN_TICKS) - 1 : 0;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      offset = (side == SIDE_ASK) ? $urandom_range(deep, near) : $urandom_range(near, deep);
      if (!planned[side][book_id].exists(offset)) begin
        return offset;
      end
    end
    return -1;
  endfunction

  task automatic sparse_refill_scenarios(input int book_id);
    int spacings[$];
    if (WIN_TICKS >= 256) begin
      spacings = '{LVL_PER_ROW + 1, LVL_PER_ROW};
    end else begin
      spacings = '{LVL_PER_ROW / 4 + 1};
    end
    foreach (spacings[index]) begin
      hold_free_book = -1;
      drain_book(book_id);
      fill_sparse(book_id, spacings[index]);
      hold_free_book = book_id;
      for (int side = 0; side < 2; side++) begin
        for (int k = 0; k < 5; k++) begin
          push_remove(book_id, 1'(side), planned_level(book_id, 1'(side), 0));
        end
      end
      scenario("five sparse removals of the best");
      while (planned_levels(
          book_id, SIDE_BID
      ) > 1) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      scenario("sparse bids removed from the best back to back");
      fill_sparse(book_id, spacings[index]);
      for (int run = 0; run < 100; run++) begin
        logic side;
        int   offset;
        side = 1'($urandom_range(1));
        repeat ($urandom_range(
            6, 2
        )) begin
          if ($urandom_range(2) != 0 && planned_levels(book_id, side) > 6) begin
            push_remove(book_id, side, planned_level(book_id, side, 0));
          end else begin
            offset = behind_tail(book_id, side);
            if (offset < 0 && planned_levels(book_id, side) != 0) begin
              offset = planned_level(book_id, side, 0) +
                  ((side == SIDE_ASK) ? -spacings[index] : spacings[index]);
            end
            if (offset >= 0 && offset < int'(WIN_TICKS)) begin
              push_add(book_id, side, offset, $urandom_range(90, 1));
            end
          end
        end
      end
      scenario("sparse removals mixed with adds behind the tail");
    end
    hold_free_book = -1;
  endtask

  // Far levels, window placement, recentering and pulls
  task automatic far_scenarios();
    int book_id;
    int center;
    int spot;
    book_id = (NUM_BOOKS > 12) ? 12 : 3;
    center  = 5000;

    // An empty side placed by its first ADD, the next ADD far below it on the next slot
    clear_book(book_id);
    push_add(book_id, SIDE_BID, 5000, 10);
    push_add(book_id, SIDE_BID, 4600, 11);
    push_add(book_id, SIDE_ASK, center + 3, 12);
    push_add(book_id, SIDE_ASK, center + 3 * WIN_TICKS, 13);
    scenario("placement with far levels in flight");

    // Cache 1200 down to 1193 in the window, far levels at 900 and 800, then four removals
    clear_book(book_id);
    for (int offset = 1200; offset >= 1193; offset--) begin
      push_add(book_id, SIDE_BID, offset, 5);
    end
    push_add(book_id, SIDE_BID, 900, 6);
    push_add(book_id, SIDE_BID, 800, 7);
    scenario("window tail with far levels behind it");
    for (int k = 0; k < 4; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("removals down to a pull past the window tail");

    // Far levels above the bid window, every one of them cached, then a new window level behind
    // them: the level is appended from the refill row and the far level below is pulled
    clear_book(book_id);
    for (int k = 0; k < 4; k++) begin
      push_add(book_id, SIDE_BID, center - k * int'(WIN_TICKS / 16), 20 + k);
    end
    push_add(book_id, SIDE_BID, center - 3 * WIN_TICKS, 30);
    scenario("window levels and a far level below");
    for (int k = 0; k < 4; k++) begin
      push_add(book_id, SIDE_BID, center + 2 * WIN_TICKS + k, 40 + k);
    end
    for (int k = 0; k < 4; k++) begin
      push_remove(book_id, SIDE_BID, center - k * int'(WIN_TICKS / 16));
    end
    push_add(book_id, SIDE_BID, center - 5 * int'(WIN_TICKS / 16), 50);
    scenario("window level behind far levels above the window");

    // Sparse window bids behind six cached far levels above the window, then removals of those
    // far levels back to back: every level that follows them lies in the window, so no view may
    // wait
    clear_book(book_id);
    for (int k = 0; k < 12; k++) begin
      push_add(book_id, SIDE_BID, center - k * int'(LVL_PER_ROW + 1), 20 + k);
    end
    scenario("sparse window bids");
    // Put the far levels at ring positions past the cache tail, where a rank taken from the
    // offset alone would call them uncached
    spot = placed(SIDE_BID, center) * int'(BUCKET_TICKS) + 3 * int'(WIN_TICKS);
    for (int k = 0; k < 6; k++) begin
      push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
    end
    scenario("far levels above the window");
    hold_free_book = book_id;
    for (int k = 0; k < 6; k++) begin
      push_remove(book_id, SIDE_BID, spot + 3 * k);
    end
    for (int k = 0; k < 4; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("far levels above the window removed back to back");
    for (int k = 0; k < 8; k++) begin
      push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
    end
    scenario("far levels above the window again");
    for (int k = 0; k < 8; k++) begin
      push_remove(book_id, SIDE_BID, spot + 3 * k);
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 8 - k));
    end
    scenario("far levels above the window and window levels removed in turn");
    hold_free_book = -1;

    // Nine far levels above sparse window bids, so that the cache ends above the window with
    // one of them uncached. Three removals of cached far levels leave the fill waiting, the
    // removal of the uncached one lets it take three window levels at once, and removals of
    // the best follow back to back.
    clear_book(book_id);
    for (int k = 0; k < 12; k++) begin
      push_add(book_id, SIDE_BID, center - k * int'(LVL_PER_ROW + 1), 20 + k);
    end
    scenario("sparse window bids for a waiting fill");
    spot = placed(SIDE_BID, center) * int'(BUCKET_TICKS) + 3 * int'(WIN_TICKS);
    for (int k = 0; k < 9; k++) begin
      push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
    end
    scenario("nine far levels above the window");
    for (int k = 0; k < 3; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    push_remove(book_id, SIDE_BID, spot);
    for (int k = 0; k < 7; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("a waiting fill let go, then removals of the best");

    // Ten far levels above window bids, so that two of them stay uncached, while the engines are
    // busy elsewhere and the jump waits: six removals of cached far levels, the two uncached ones,
    // which let the fill take six window levels at once, and removals of the best right behind
    // it, all back to back. Once with one window level a row, once dense.
    for (int spacing = int'(LVL_PER_ROW); spacing >= 3; spacing -= int'(LVL_PER_ROW) - 3) begin
      clear_book(book_id);
      for (int k = 0; k < 12; k++) begin
        push_add(book_id, SIDE_BID, center - k * spacing, 20 + k);
      end
      scenario($sformatf("window bids every %0d ticks for a waiting fill", spacing));
      trigger_wait_book = book_id;
      spot = placed(SIDE_BID, center) * int'(BUCKET_TICKS) + 3 * int'(WIN_TICKS);
      for (int k = 0; k < 10; k++) begin
        push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
      end
      scenario("ten far levels above the window");
      hold_free_book = book_id;
      for (int k = 0; k < 6; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      push_remove(book_id, SIDE_BID, spot + 3);
      push_remove(book_id, SIDE_BID, spot);
      for (int k = 0; k < 8; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      scenario($sformatf("a waiting fill of bids every %0d ticks let go in a burst", spacing));
      hold_free_book = -1;
      run_held_jump(book_id);
    end

    // A sparse side whose fifth level lives far away: pulls fill the cache
    clear_book(book_id);
    for (int k = 0; k < 8; k++) begin
      push_add(book_id, SIDE_BID, center - k, 20 + k);
    end
    push_add(book_id, SIDE_BID, center - 2 * WIN_TICKS, 30);
    push_add(book_id, SIDE_BID, center - 3 * WIN_TICKS, 31);
    push_add(book_id, SIDE_BID, center - 3 * WIN_TICKS - 7, 32);
    scenario("fill with far levels behind the window");
    for (int k = 0; k < 6; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("removals down to the far levels");

    // Empty the window with far levels left, then jump
    while (planned_level(
        book_id, SIDE_BID, 0
    ) >= center - WIN_TICKS) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("window emptied with far levels left");

    // ADD above the bid window and below the ask window, shown at once
    fill_side(book_id, SIDE_ASK, center + 10, 3, 12);
    scenario("fill asks");
    spot = planned_level(book_id, SIDE_BID, 0);
    push_add(book_id, SIDE_BID, spot + 4 * WIN_TICKS, 40);
    push_add(book_id, SIDE_ASK, planned_level(book_id, SIDE_ASK, 0) - 3 * WIN_TICKS, 41);
    push_remove(book_id, SIDE_BID, spot);
    scenario("add beyond the better end of the window");

    // Slides: walk the best bid up and down across the window's buckets
    clear_book(book_id);
    for (int k = 0; k < 10; k++) begin
      push_add(book_id, SIDE_BID, center - 3 * k, 50 + k);
    end
    scenario("fill for slides");
    for (int k = 1; k <= 3 * int'(BUCKET_TICKS); k += 2) begin
      push_add(book_id, SIDE_BID, center + k, 60);
    end
    scenario("best walks up");
    for (int k = 0; k < 40; k++) begin
      push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
    end
    scenario("best walks down");

    // Window at the ends of the range
    clear_book(book_id);
    push_add(book_id, SIDE_BID, 3, 70);
    push_add(book_id, SIDE_ASK, RANGE_TICKS - 2, 71);
    push_add(book_id, SIDE_BID, 1, 72);
    push_add(book_id, SIDE_ASK, RANGE_TICKS - 1, 73);
    scenario("windows at the range ends");

    // Pull merges with concurrent slots on the same side
    clear_book(book_id);
    for (int k = 0; k < 6; k++) begin
      push_add(book_id, SIDE_ASK, center + k, 80 + k);
    end
    for (int k = 0; k < 12; k++) begin
      push_add(book_id, SIDE_ASK, center + 2 * WIN_TICKS + 5 * k, 90 + k);
    end
    scenario("asks with far levels");
    for (int k = 0; k < 300; k++) begin
      int choice;
      choice = $urandom_range(9);
      if (choice < 4 && planned_levels(book_id, SIDE_ASK) > 1) begin
        push_remove(book_id, SIDE_ASK, planned_level(book_id, SIDE_ASK, $urandom_range(6)));
      end else if (choice < 7) begin
        push_add(book_id, SIDE_ASK, new_offset(book_id, SIDE_ASK), $urandom_range(90, 1));
      end else if (choice < 8) begin
        push_reduce(book_id, SIDE_ASK, planned_level(book_id, SIDE_ASK, $urandom_range(9)));
      end else begin
        push_idle(1);
      end
    end
    scenario("pulls with concurrent slots");

    // Both sides left short with far levels behind the window, then a change of book state that
    // publishes both while their pulls are still out
    clear_book(book_id);
    for (int k = 1; k <= 3; k++) begin
      push_add(book_id, SIDE_BID, center - k, 20 + k);
      push_add(book_id, SIDE_ASK, center + k, 30 + k);
    end
    for (int k = 0; k < 6; k++) begin
      push_add(book_id, SIDE_BID, center - 3 * WIN_TICKS - 2 * k, 40 + k);
      push_add(book_id, SIDE_ASK, center + 3 * WIN_TICKS + 2 * k, 50 + k);
    end
    scenario("both sides with far levels behind the window");
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < 4; k++) begin
        push_remove(book_id, 1'(side), planned_level(book_id, 1'(side), 0));
      end
    end
    push_slot(SLOT_EVENT, EV_ADD, book_id, SIDE_BID, 0, 1'b1, 0, 1'b0, 1'b0);
    queue[$].state_changed = 1'b1;
    queue[$].state = ST_STALE;
    scenario("change of state while both views wait");

    // An ask view held for a late pull, filled in a building book without being published, then
    // published by a change of state on the bid side before the pull merges. The merge must not
    // publish the asks again.
    clear_book(book_id);
    for (int k = 1; k <= 6; k++) begin
      push_add(book_id, SIDE_ASK, center + k, 20 + k);
      push_add(book_id, SIDE_BID, center - k, 30 + k);
    end
    for (int k = 0; k < 6; k++) begin
      push_add(book_id, SIDE_ASK, center + 3 * WIN_TICKS + 2 * k, 40 + k);
    end
    foreach (queue[k]) begin
      queue[k].state         = ST_LIVE;
      queue[k].state_changed = 1'b0;
    end
    scenario("asks with far levels behind the window");
    pull_delay = 200;
    for (int k = 0; k < 4; k++) begin
      push_remove(book_id, SIDE_ASK, planned_level(book_id, SIDE_ASK, 0));
      queue[$].state         = ST_LIVE;
      queue[$].state_changed = 1'b0;
    end
    push_idle(8);
    for (int k = 1; k <= 2; k++) begin
      push_add(book_id, SIDE_ASK, center + k, 50 + k);
      queue[$].state         = ST_BUILDING;
      queue[$].state_changed = 1'b0;
    end
    push_idle(8);
    push_slot(SLOT_EVENT, EV_ADD, book_id, SIDE_BID, 0, 1'b1, 0, 1'b0, 1'b0);
    queue[$].state_changed = 1'b1;
    queue[$].state = ST_LIVE;
    scenario("change of state publishing an owed ask view before its merge");
    pull_delay = 0;

    // An empty ask cache that waits for a far level above the window while sparse window levels
    // arrive in rows of their own. The late merge brings the far level and one window row, and
    // the view must stay held until the window levels behind it are cached.
    clear_book(book_id);
    pull_delay = 300;
    push_add(book_id, SIDE_ASK, center, 20);
    for (int k = 0; k < 8; k++) begin
      push_add(book_id, SIDE_ASK, center + 3 * WIN_TICKS + 2 * k, 21 + k);
    end
    for (int k = 0; k < 7; k++) begin
      push_remove(book_id, SIDE_ASK, center + 3 * WIN_TICKS + 2 * k);
    end
    push_remove(book_id, SIDE_ASK, center);
    push_add(book_id, SIDE_ASK, center - 2 * WIN_TICKS, 30);
    for (int k = 1; k <= 6; k++) begin
      push_add(book_id, SIDE_ASK, center + k * int'(LVL_PER_ROW + 1), 30 + k);
    end
    push_idle(16);
    scenario("window asks behind a far level above an empty cache");
    pull_delay = 0;

    // Nine far bids above window bids that lie one a row, so that one stays uncached. Removals
    // leave three of them cached and the view held for a late pull, whose merge caches the last
    // far level and the first window row. A removal of the best right behind that merge needs
    // the second window row, which the row it searched, from before the merge, does not point at.
    for (int gap = 1; gap <= 6; gap++) begin
      clear_book(book_id);
      for (int k = 0; k < 8; k++) begin
        push_add(book_id, SIDE_BID, center - k * int'(LVL_PER_ROW), 20 + k);
      end
      scenario("window bids one a row");
      trigger_wait_book = book_id;
      spot = placed(SIDE_BID, center) * int'(BUCKET_TICKS) + 3 * int'(WIN_TICKS);
      for (int k = 0; k < 9; k++) begin
        push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
      end
      scenario("nine far levels above the window");
      pull_delay = 100;
      merge_follow_book = book_id;
      merge_follow_gap = gap;
      for (int k = 0; k < 5; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      scenario($sformatf("a removal %0d slots behind the merge of the last far level", gap));
      pull_delay = 0;
      merge_follow_book = -1;
      run_held_jump(book_id);
    end

    // Window bids one a row behind nine far bids above the window, removed from the best down
    // to one uncached far level while the pull of the emptied cache is held back. The DELETE of
    // that far level then runs with no other slot of the side in flight. Partial CANCELs deep in
    // the book let the cache grow, and removals of the best follow one to six slots later.
    for (int gap = 1; gap <= 6; gap++) begin
      clear_book(book_id);
      for (int k = 0; k < 12; k++) begin
        push_add(book_id, SIDE_BID, center - k * int'(LVL_PER_ROW), 20 + k);
      end
      scenario("window bids one a row behind far bids");
      trigger_wait_book = book_id;
      spot = placed(SIDE_BID, center) * int'(BUCKET_TICKS) + 3 * int'(WIN_TICKS);
      for (int k = 0; k < 9; k++) begin
        push_add(book_id, SIDE_BID, spot + 3 * k, 40 + k);
      end
      scenario("nine far levels above window bids one a row");
      pull_delay = 400;
      for (int k = 0; k < 8; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      push_idle(16);
      push_remove(book_id, SIDE_BID, spot);
      for (int k = 0; k < 4; k++) begin
        push_reduce(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 11));
      end
      push_idle(gap - 1);
      for (int k = 0; k < 4; k++) begin
        push_remove(book_id, SIDE_BID, planned_level(book_id, SIDE_BID, 0));
      end
      scenario(
          $sformatf(
          "the last far level above an empty cache removed alone, removals %0d slots later", gap));
      pull_delay = 0;
      run_held_jump(book_id);
    end

    // A CLEAR with both sides full, then fresh windows
    clear_book(book_id);
    push_add(book_id, SIDE_BID, 9000, 5);
    push_add(book_id, SIDE_ASK, 9001, 6);
    scenario("fresh windows after a clear");
  endtask

  `include "tb_side_above.svh"

  initial begin
    cycles                = 0;
    errors                = 0;
    checked_views         = 0;
    published             = 0;
    last_book             = 0;
    triggers              = 0;
    recenters             = 0;
    merges                = 0;
    holds                 = 0;
    far_slots             = 0;
    state_reads           = 0;
    release_fills         = 0;
    hold_free_book        = -1;
    trigger_wait_book     = -1;
    merge_follow_book     = -1;
    merge_follow_gap      = 1;
    pull_delay            = 0;
    refill_row_d1         = '0;
    refill_row_d2         = '0;
    replace_pending_valid = 1'b0;
    replace_pending_mask  = '0;
`ifndef SIDE_WITH_LEVEL
    refill_bus.gnt = 1'b1;
`endif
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
    watchdog_cycles = 40 * random_slots + 200000;

    // Reset and walk
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done || !level_init_done) @(posedge clk);
    $display("[%0t] init walk done after %0d cycles", $time, cycles);
    @(negedge clk);

    above_alone();
    window_scenarios();
    if (FAR_LEVELS) begin
      far_scenarios();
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
    above_scenarios();

    $display(
        "far slots %0d, triggers %0d, recenters %0d, state reads %0d, release fills %0d, merges %0d, held %0d",
        far_slots, triggers, recenters, state_reads, release_fills, merges, holds);
    if (errors == 0 && checked_views != 0 && (!FAR_LEVELS || (far_slots != 0 && merges != 0
        && recenters != 0 && state_reads != 0))) begin
      $display("PASS: %0d updates, %0d views checked, %0d cycles", published, checked_views,
               cycles);
    end else begin
      $display("FAIL: %0d errors, %0d views checked", errors, checked_views);
      $fatal(1, "side stage testbench failed");
    end
    $finish;
  end

endmodule
