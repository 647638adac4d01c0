// Level path through the level store and the far store

module tb_far_level;
  import gob_pkg::*;

`ifdef LEVEL_NO_FAR
  localparam bit FAR_LEVELS = 1'b0;
`else
  localparam bit FAR_LEVELS = 1'b1;
`endif
  localparam int MAX_ERRORS = 20;
  localparam int BOOKS_USED = (NUM_BOOKS > 4) ? 4 : NUM_BOOKS - 1;
  localparam int ENGINE_BOOK = BOOKS_USED;
  localparam int FAR_POOL = (FAR_ROWS >= 64) ? 41 : 3;

  // Slot with the window decisions the side stage would make
  typedef struct {
    gob_slot_t            slot;
    bit                   in_far;
    bit                   read_both;
    gob_level_t           expect_old;
    gob_level_t           expect_new;
    logic [LVL_ROW_W-1:0] wdata;
  } tb_slot_t;

  logic clk;
  logic rst_n;
  logic level_init_done;
  logic far_init_done;

  gob_pipe_if pipe ();
  gob_level_if level_bus ();
  gob_refill_if refill_bus ();
  gob_win_if win_bus ();
  gob_far_if far_bus ();
  gob_lvleng_if lvleng_bus ();
  gob_fareng_if rc0_bus ();
  gob_fareng_if rc1_bus ();
  gob_fareng_if pull_bus ();
  gob_bookst_if bookst_bus ();

  gob_level #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .level    (level_bus.level),
      .refill   (refill_bus.level),
      .win      (win_bus.reader),
      .far      (far_bus.level),
      .lvleng   (lvleng_bus.level),
      .init_done(level_init_done)
  );

  gob_far u_far (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .far      (far_bus.far),
      .rc0      (rc0_bus.far),
      .rc1      (rc1_bus.far),
      .pull     (pull_bus.far),
      .bookst   (bookst_bus.far),
      .init_done(far_init_done)
  );

  tb_slot_t   stage        [ 1:STAGES];
  gob_level_t levels         [longint];
  int         side_levels  [NUM_BOOKS] [2];
  int         cycle;
  int         errors;
  int         checked;
  int         far_ops;
  int         rows_checked;
  bit         allow_full;
  int         refusals;
  longint     refused_key;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign bookst_bus.far_sweep_epoch = '0;
  assign refill_bus.req = 1'b0;
  assign refill_bus.side = 1'b0;
  assign refill_bus.book = '0;
  assign refill_bus.rrow = '0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: tb_far_level stopped after %0d errors", errors);
  endtask

  function automatic longint key_of(int book, bit side, int offset);
    return (longint'(book) << 15) | (longint'(side) << 14) | longint'(offset);
  endfunction

  function automatic gob_level_t value(longint key);
    return levels.exists(key) ? levels[key] : '0;
  endfunction

  // Model update that keeps the number of levels of each side
  function automatic void set_level(longint key, gob_level_t level);
    int book = int'(key >> 15);
    int side = int'(key[14]);
    if (levels.exists(key)) side_levels[book][side]--;
    if (level.count == 0) levels.delete(key);
    else begin
      levels[key] = level;
      side_levels[book][side]++;
    end
  endfunction

  function automatic tb_slot_t idle_slot();
    tb_slot_t entry;
    entry.slot       = '0;
    entry.in_far     = 1'b0;
    entry.read_both  = 1'b0;
    entry.expect_old = '0;
    entry.expect_new = '0;
    entry.wdata      = '0;
    return entry;
  endfunction

  // Level operation on a window level (offset below WIN_TICKS) or a far level
  function automatic tb_slot_t level_slot(int book, bit side, int offset, bit add, int qty);
    tb_slot_t entry = idle_slot();
    entry.slot.valid     = 1'b1;
    entry.slot.kind      = SLOT_EVENT;
    entry.slot.tracked   = 1'b1;
    entry.slot.lvl_valid = 1'b1;
    entry.slot.book      = BOOK_W'(book);
    entry.slot.side      = side;
    entry.slot.offset    = OFFSET_W'(offset);
    entry.slot.lvl_add   = add;
    entry.slot.lvl_qty   = QTY_W'(qty);
    entry.slot.lvl_cnt   = 1'b1;
    entry.in_far         = FAR_LEVELS && offset >= WIN_TICKS;
    return entry;
  endfunction

  function automatic tb_slot_t engine_slot(int book, bit side, bit read, bit write, bit zero,
                                           int rrow, int wrow);
    tb_slot_t entry = idle_slot();
    entry.slot.valid        = 1'b1;
    entry.slot.kind         = SLOT_ENGINE;
    entry.slot.eng.book     = BOOK_W'(book);
    entry.slot.eng.side     = side;
    entry.slot.eng.lvl_re   = read;
    entry.slot.eng.rrow     = LVL_RROW_W'(rrow);
    entry.slot.eng.lvl_we   = write;
    entry.slot.eng.lvl_zero = zero;
    entry.slot.eng.wrow     = LVL_RROW_W'(wrow);
    for (int lane = 0; lane < LVL_PER_ROW; lane++) begin
      gob_level_t level;
      level.qty = $urandom_range(1, 5000);
      level.count = CNT_W'($urandom_range(1, 9));
      entry.wdata[lane*LEVEL_W+:LEVEL_W] = level;
    end
    return entry;
  endfunction

  // Level operation as one event at a time would apply it
  function automatic gob_level_t apply(gob_level_t old, gob_slot_t slot);
    gob_level_t result;
    longint     qty;
    int         count;
    if (slot.lvl_add) begin
      qty   = longint'(old.qty) + longint'(slot.lvl_qty);
      count = int'(old.count) + 1;
    end else begin
      qty   = longint'(old.qty) - longint'(slot.lvl_qty);
      count = int'(old.count) - 1;
    end
    result.qty   = (qty < 0) ? '0 : QTY_W'(qty);
    result.count = (count < 0) ? '0 : CNT_W'(count);
    if (result.count == 0) result.qty = '0;
    return result;
  endfunction

  // Newest older slot on the same level, as the hazard unit selects it
  function automatic logic [2:0] forward_select();
    logic [2:0] select = '0;
    for (int k = 2; k >= 0; k--) begin
      gob_slot_t older = stage[11+k].slot;
      gob_slot_t young = stage[10].slot;
      if (older.valid && older.tracked && older.lvl_valid && young.valid && young.tracked
          && young.lvl_valid && older.book == young.book && older.side == young.side
          && older.offset == young.offset) begin
        select = 3'b001 << k;
      end
    end
    return select;
  endfunction

  // Expected row of an engine read, from the model
  function automatic logic [LVL_ROW_W-1:0] model_row(int book, bit side, int rrow);
    logic [LVL_ROW_W-1:0] row = '0;
    for (int lane = 0; lane < LVL_PER_ROW; lane++) begin
      row[lane*LEVEL_W+:LEVEL_W] = value(key_of(book, side, rrow * LVL_PER_ROW + lane));
    end
    return row;
  endfunction

  task automatic step(tb_slot_t next);
    @(negedge clk);
    cycle++;
    for (int n = STAGES; n >= 2; n--) stage[n] = stage[n-1];
    stage[1] = next;
    for (int n = 1; n <= STAGES; n++) pipe.s[n] = stage[n].slot;
    pipe.lvl_fwd_sel = forward_select();

    // Read both stores now and then, also where the other one holds a level at the same ring
    // position, as the side stage does while the window may still be placed
    if (FAR_LEVELS && stage[7].slot.valid && stage[7].slot.lvl_valid) begin
      stage[7].read_both = $urandom_range(0, 1);
    end

    // Side stage decisions at S7 and S11
    win_bus.rd_level = !stage[7].in_far || stage[7].read_both;
    win_bus.rd_far   = stage[7].in_far || stage[7].read_both;
    win_bus.pick_far = stage[10].in_far;
    win_bus.in_far   = stage[11].in_far;
    lvleng_bus.wdata = stage[11].wdata;

    // Expected result of the slot in S11, applied in slot order
    if (stage[11].slot.valid && stage[11].slot.tracked && stage[11].slot.lvl_valid) begin
      longint key = key_of(stage[11].slot.book, stage[11].slot.side, stage[11].slot.offset);
      stage[11].expect_old = value(key);
      stage[11].expect_new = apply(stage[11].expect_old, stage[11].slot);
      set_level(key, stage[11].expect_new);
      if (stage[11].in_far) far_ops++;
    end

    #1;
    if (stage[11].slot.valid && stage[11].slot.tracked && stage[11].slot.lvl_valid) begin
      checked++;
      if (!level_bus.valid || level_bus.old_level !== stage[11].expect_old
          || level_bus.new_level !== stage[11].expect_new) begin
        fail($sformatf(
             "book %0d side %0d offset %0d: old %p new %p, expected %p %p",
             stage[11].slot.book,
             stage[11].slot.side,
             stage[11].slot.offset,
             level_bus.old_level,
             level_bus.new_level,
             stage[11].expect_old,
             stage[11].expect_new
             ));
      end
      if (level_bus.far_full && !allow_full) fail("far store full at low load");

      // Drop a refused level from the model, so that younger slots see it absent
      if (level_bus.far_full && allow_full) begin
        longint key = key_of(stage[11].slot.book, stage[11].slot.side, stage[11].slot.offset);
        if (stage[11].expect_old.count != 0) fail("far store refused a level it holds");
        set_level(key, '0);
        refusals++;
        refused_key = key;
      end
    end else if (level_bus.valid) begin
      fail("level result without a level operation");
    end
    if (!FAR_LEVELS && (far_bus.rd || far_bus.wr)) fail("far store used in the no-far build");

    // Engine rows
    if (stage[10].slot.valid && stage[10].slot.kind == SLOT_ENGINE && stage[10].slot.eng.lvl_re)
    begin
      logic [LVL_ROW_W-1:0] expected = model_row(
          stage[10].slot.eng.book, stage[10].slot.eng.side, stage[10].slot.eng.rrow
      );
      rows_checked++;
      if (!lvleng_bus.rvalid || lvleng_bus.rdata !== expected) begin
        fail($sformatf(
             "engine read of row %0d book %0d side %0d differs",
             stage[10].slot.eng.rrow,
             stage[10].slot.eng.book,
             stage[10].slot.eng.side
             ));
      end
    end else if (lvleng_bus.rvalid) begin
      fail("engine row without a read");
    end
    if (stage[11].slot.valid && stage[11].slot.kind == SLOT_ENGINE && stage[11].slot.eng.lvl_we)
    begin
      for (int side = 0; side < 2; side++) begin
        if (stage[11].slot.eng.lvl_zero || side == stage[11].slot.eng.side) begin
          for (int lane = 0; lane < LVL_PER_ROW; lane++) begin
            longint key = key_of(
                stage[11].slot.eng.book, side, stage[11].slot.eng.wrow * LVL_PER_ROW + lane
            );
            gob_level_t level = stage[11].wdata[lane*LEVEL_W+:LEVEL_W];
            set_level(key, stage[11].slot.eng.lvl_zero ? '0 : level);
          end
        end
      end
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(idle_slot());
  endtask

  // Random level traffic, window and far, with back-to-back slots on one level
  task automatic traffic(int cycles);
    int last_book = 0;
    bit last_side = 0;
    int last_offset = 0;
    repeat (cycles) begin
      int pick = $urandom_range(0, 99);
      if (pick < 10) begin
        step(idle_slot());
      end else begin
        int book = $urandom_range(0, BOOKS_USED - 1);
        bit side = $urandom_range(0, 1);
        int offset = (pick < 55 || !FAR_LEVELS) ? $urandom_range(
            0, WIN_TICKS - 1
        ) : WIN_TICKS + $urandom_range(
            0, FAR_POOL - 1
        ) * 97;
        bit add;
        if (pick > 85) begin
          book   = last_book;
          side   = last_side;
          offset = last_offset;
        end
        add = value(key_of(book, side, offset)).count == 0 || $urandom_range(0, 99) < 60;
        step(level_slot(book, side, offset, add, $urandom_range(1, 900)));
        last_book   = book;
        last_side   = side;
        last_offset = offset;
      end
    end
    idle(STAGES);
  endtask

  // Fill the far store until it refuses a level, then send back-to-back slots on that level.
  // The younger slots are forwarded from the refused one and must find the level absent.
  task automatic refuse_forward();
    int limit = FAR_BANKS * FAR_ROWS * FAR_WAYS + 64;
    int added = 0;
    int first_refusals;
    int book;
    bit side;
    int offset;
    allow_full = 1'b1;
    while (refusals == 0 && added < limit) begin
      book   = added % BOOKS_USED;
      side   = (added / BOOKS_USED) % 2;
      offset = WIN_TICKS + added / (2 * BOOKS_USED);
      step(level_slot(book, side, offset, 1'b1, $urandom_range(1, 900)));
      added++;
    end
    idle(STAGES);
    $display("tb_far_level: far store refused a level after %0d new far levels", added);
    if (refusals == 0) begin
      fail("far store never refused a level");
      return;
    end
    first_refusals = refusals;
    book = int'(refused_key >> 15);
    side = refused_key[14];
    offset = int'(refused_key[13:0]);
    step(level_slot(book, side, offset, 1'b1, 10));
    step(level_slot(book, side, offset, 1'b1, 20));
    step(level_slot(book, side, offset, 1'b0, 20));
    step(level_slot(book, side, offset, 1'b1, 30));
    idle(STAGES);
    $display("tb_far_level: %0d refusals of one level in back-to-back slots",
             refusals - first_refusals);
    if (refusals - first_refusals != 3) fail("refused level not refused again on every ADD");
    allow_full = 1'b0;
  endtask

  // Engine rows of a quiet book: write, read back, zero
  task automatic engine_rows(int rounds);
    repeat (rounds) begin
      bit side = $urandom_range(0, 1);
      int wrow = $urandom_range(0, LVL_ROWS_PER_WIN - 1);
      int rrow = $urandom_range(0, LVL_ROWS_PER_WIN - 1);
      step(engine_slot(ENGINE_BOOK, side, 1'b0, 1'b1, 1'b0, 0, wrow));
      step(engine_slot(ENGINE_BOOK, side, 1'b1, 1'b0, 1'b0, rrow, 0));
      idle(3);
      step(engine_slot(ENGINE_BOOK, side, 1'b1, 1'b0, 1'b0, wrow, 0));
      idle(3);
      if ($urandom_range(0, 3) == 0) begin
        step(engine_slot(ENGINE_BOOK, side, 1'b0, 1'b1, 1'b1, 0, wrow));
        idle(3);
        step(engine_slot(ENGINE_BOOK, !side, 1'b1, 1'b0, 1'b0, wrow, 0));
      end
      idle(STAGES);
    end
  endtask

  initial begin
    for (int n = 1; n <= STAGES; n++) begin
      stage[n]  = idle_slot();
      pipe.s[n] = '0;
    end
    foreach (side_levels[book, side]) side_levels[book][side] = 0;
    pipe.ord_fwd_sel = '0;
    pipe.lvl_fwd_sel = '0;
    pipe.side_older = '0;
    win_bus.rd_level = 1'b0;
    win_bus.rd_far = 1'b0;
    win_bus.pick_far = 1'b0;
    win_bus.in_far = 1'b0;
    lvleng_bus.wdata = '0;
    rc0_bus.req = 1'b0;
    rc1_bus.req = 1'b0;
    pull_bus.req = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!(level_init_done && far_init_done)) idle(1);
    $display("tb_far_level: initialized after %0d cycles, far levels %0b", cycle, FAR_LEVELS);

    traffic(6000);
    engine_rows(40);
    traffic(3000);
    if (FAR_LEVELS) refuse_forward();

    $display("tb_far_level: %0d level operations checked (%0d far), %0d engine rows read", checked,
             far_ops, rows_checked);
    if (FAR_LEVELS && far_ops == 0) fail("no far level operation");
    if (errors == 0) $display("PASS tb_far_level");
    else $display("FAIL tb_far_level: %0d errors", errors);
    $finish;
  end

endmodule
