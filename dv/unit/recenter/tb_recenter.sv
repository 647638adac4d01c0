// Recentering unit testbench

module tb_recenter;
  import gob_pkg::*;
  import gob_recenter_pkg::*;

  localparam int unsigned FAR_LATENCY = 3;
  localparam int unsigned RESERVE_EVERY = 16;
  localparam int unsigned SLIDE_LIMIT = 400;
  localparam int unsigned JUMP_LIMIT = 1200;
  localparam int unsigned RUN_TIMEOUT = 20000;
  localparam int unsigned QUEUES_FREE = 4;

  typedef logic [BOOK_W+OFFSET_W:0] key_t;
  typedef logic [BOOK_W+LVL_RROW_W:0] row_key_t;
  typedef logic [BOOK_W+8:0] count_key_t;
  typedef int int_queue_t[$];

  // Far response waiting for its cycle
  typedef struct {
    longint     due;
    logic       hit;
    gob_level_t level;
    logic       full;
    logic       found;
    logic [7:0] bucket;
    logic [6:0] count;
  } far_rsp_t;

  // Far request granted and not yet executed
  typedef struct {
    int                 port;
    longint             granted;
    gob_far_op_e        op;
    int                 book;
    logic               side;
    logic [EPOCH_W-1:0] epoch;
    int                 offset;
    gob_level_t         level;
    logic               toward_high;
  } far_req_t;

  // Main far write riding on an input slot
  typedef struct {
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    logic                far_write;
    gob_level_t          level;
    logic [SEQ_W-1:0]    seq;
    logic                clear;
    logic                live;
    logic [PARK_Q_W-1:0] queue;
  } input_t;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  gob_pipe_if pipe ();
  gob_rc_if rc ();
  gob_eng_if eng ();
  gob_claim_if claim ();
  gob_lvleng_if lvl ();
  gob_fareng_if far_rc0 ();
  gob_fareng_if far_rc1 ();
  gob_fareng_if far_pull ();
  gob_far_if far_mon ();
  gob_bookst_if bookst ();
  gob_stat_if stat ();

  // Publish no side outside a merge, because the side model here never sends a held view itself
  assign rc.pull_published = 2'b00;

  // Keep the snapshot engine quiet
  assign eng.req[ENG_SNAP] = 1'b0;
  assign eng.cmd[ENG_SNAP] = '0;

  gob_recenter dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe    (pipe),
      .rc      (rc),
      .eng     (eng),
      .claim   (claim),
      .lvl     (lvl),
      .far_rc0 (far_rc0),
      .far_rc1 (far_rc1),
      .far_pull(far_pull),
      .far_mon (far_mon),
      .bookst  (bookst),
      .stat    (stat)
  );

  // Reference levels of every book side, and the stores the unit moves them between
  gob_level_t                    truth          [      key_t];
  gob_level_t                    far_store      [      key_t];
  int                            far_counts     [count_key_t];
  int                            far_capacity;
  logic        [  LVL_ROW_W-1:0] level_rows     [  row_key_t];
  bucket_t                       win            [          2] [NUM_BOOKS];
  logic        [  WIN_TICKS-1:0] bits           [          2] [NUM_BOOKS];
  logic                          cache_empty    [          2] [NUM_BOOKS];
  int                            cache_size     [          2] [NUM_BOOKS];
  logic        [    EPOCH_W-1:0] epochs         [  NUM_BOOKS];
  key_t                          dropped        [          $];

  // Hazard stand-in
  logic                          input_busy;
  int                            input_rate;
  input_t                        injected       [          $];
  int                            inject_count;
  input_t                        inject_head;
  logic                          issue_busy;
  int                            issue_count;
  input_t                        issue_head;
  logic                          issue_injected;
  logic                          issue_far;
  logic                          input_draw;
  logic        [            1:0] engine_rr;
  gob_slot_t                     issue;
  logic        [    ENGINES-1:0] grant;
  logic                          claim_bound    [PARK_QUEUES];
  logic        [     BOOK_W-1:0] claim_book_q   [PARK_QUEUES];
  int                            quiet_wait     [PARK_QUEUES];
  int                            queues_free;
  logic        [            1:0] claim_granted;
  int                            claim_delay    [          2];

  // Far port stand-in
  far_rsp_t                      far_rsp        [          3] [        $];
  far_req_t                      far_later      [          $];
  logic                          far_turn;
  logic        [            2:0] far_gnt;

  // Results seen at the ports
  int                            done_count     [  NUM_BOOKS];
  int                            stale_count    [  NUM_BOOKS];
  int                            slides;
  int                            jumps;
  int                            last_cycles    [  NUM_BOOKS];
  longint                        release_cycle  [  NUM_BOOKS];
  int                            trig_waits;
  int                            max_slide;
  int                            max_jump;
  int                            merges;
  int                            held_merges    [int];
  int                            side_merges    [int];
  logic        [   OFFSET_W-1:0] merged_from;
  int                            pull_from_of   [          2] [NUM_BOOKS];
  int                            pull_from_alt  [          2] [NUM_BOOKS];
  gob_pulled_t [PULL_LEVELS-1:0] merged;
  logic                          merged_held;
  logic        [      SEQ_W-1:0] merged_seq;
  logic        [   LOCATE_W-1:0] merged_locate;
  logic        [     BOOK_W-1:0] merged_book;
  logic                          merged_side;
  int                            merge_errors;
  int                            stale_lookups;
  logic                          quiet_checks;
  int                            pull_removals;
  int                            short_merges;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic key_t key_of(input int book, input logic side, input int offset);
    return {BOOK_W'(book), side, OFFSET_W'(offset)};
  endfunction

  function automatic count_key_t count_key(input int book, input logic side, input int offset);
    return {BOOK_W'(book), side, 8'(offset / FAR_BUCKET_TICKS)};
  endfunction

  function automatic bit in_window(input int start, input int offset);
    return offset >= start * BUCKET_TICKS && offset < start * BUCKET_TICKS + WIN_TICKS;
  endfunction

  function automatic row_key_t row_key(input int book, input logic side, input int offset);
    int ring;
    ring = offset % WIN_TICKS;
    return {BOOK_W'(book), side, LVL_RROW_W'(ring / LVL_PER_ROW)};
  endfunction

  function automatic bit better(input logic side, input int a, input int b);
    return (side == SIDE_ASK) ? a < b : a > b;
  endfunction

  function automatic int rank(input logic side, input int offset);
    return (side == SIDE_ASK) ? offset : RANGE_TICKS - 1 - offset;
  endfunction

  // Far store model: counts per 64-tick bucket follow every insert and delete
  function automatic void far_put(input int book, input logic side, input int offset,
                                  input gob_level_t level);
    key_t key;
    key = key_of(book, side, offset);
    if (far_store.exists(key)) begin
      if (level == '0) begin
        far_store.delete(key);
        far_counts[count_key(book, side, offset)]--;
      end else begin
        far_store[key] = level;
      end
    end else if (level != '0) begin
      far_store[key] = level;
      if (!far_counts.exists(count_key(book, side, offset))) begin
        far_counts[count_key(book, side, offset)] = 0;
      end
      far_counts[count_key(book, side, offset)]++;
    end
  endfunction

  function automatic int far_count(input int book, input logic side, input int bucket);
    count_key_t key;
    key = {BOOK_W'(book), side, 8'(bucket)};
    return far_counts.exists(key) ? far_counts[key] : 0;
  endfunction

  function automatic gob_level_t row_level(input int book, input logic side, input int offset);
    row_key_t key;
    int       lane;
    key  = row_key(book, side, offset);
    lane = (offset % WIN_TICKS) % LVL_PER_ROW;
    if (!level_rows.exists(key)) begin
      return '0;
    end
    return level_rows[key][lane*LEVEL_W+:LEVEL_W];
  endfunction

  function automatic void row_put(input int book, input logic side, input int offset,
                                  input gob_level_t level);
    row_key_t key;
    int       lane;
    key  = row_key(book, side, offset);
    lane = (offset % WIN_TICKS) % LVL_PER_ROW;
    if (!level_rows.exists(key)) begin
      level_rows[key] = '0;
    end
    level_rows[key][lane*LEVEL_W+:LEVEL_W] = level;
    bits[side][book][offset%WIN_TICKS] = level != '0;
  endfunction

  // Execute one far request a cycle after its grant, after that cycle's main write
  function automatic far_rsp_t far_execute(input gob_far_op_e op, input int book, input logic side,
                                           input logic [EPOCH_W-1:0] epoch, input int offset,
                                           input gob_level_t level, input logic toward_high,
                                           input logic from_pull, input longint granted);
    far_rsp_t rsp;
    key_t     key;
    rsp     = '{default: '0};
    rsp.due = granted + FAR_LATENCY;
    key     = key_of(book, side, offset);
    // A pull may still run on an epoch that has changed, and then finds nothing
    if (epoch != epochs[book]) begin
      if (!from_pull) begin
        $error("far request for book %0d carries epoch %0d, expected %0d", book, epoch,
               epochs[book]);
        errors++;
      end
      stale_lookups++;
      return rsp;
    end
    case (op)
      FAR_LOOKUP: begin
        rsp.hit   = far_store.exists(key);
        rsp.level = rsp.hit ? far_store[key] : '0;
      end
      FAR_INSERT: begin
        if (far_store.exists(key)) begin
          $error("far insert of book %0d side %0d offset %0d, which is present", book, side,
                 offset);
          errors++;
          rsp.hit = 1'b1;
          far_put(book, side, offset, '0);
          far_put(book, side, offset, level);
        end else if (far_store.num() >= far_capacity) begin
          rsp.full = 1'b1;
          dropped.push_back(key);
        end else begin
          far_put(book, side, offset, level);
        end
      end
      FAR_DELETE: begin
        rsp.hit   = far_store.exists(key);
        rsp.level = rsp.hit ? far_store[key] : '0;
        far_put(book, side, offset, '0);
      end
      default: begin
        for (int step = 0; step < FAR_BUCKETS; step++) begin
          int bucket;
          bucket = toward_high ? offset / FAR_BUCKET_TICKS + step : offset / FAR_BUCKET_TICKS - step;
          if (bucket < 0 || bucket >= FAR_BUCKETS) begin
            break;
          end
          if (far_count(book, side, bucket) != 0) begin
            rsp.found  = 1'b1;
            rsp.bucket = 8'(bucket);
            rsp.count  = 7'(far_count(book, side, bucket));
            break;
          end
        end
      end
    endcase
    return rsp;
  endfunction

  // Issue: one slot in 16 for the engines under busy input, every free cycle otherwise
  always_comb begin
    logic input_slot;
    logic reserved;
    int   pick;
    issue          = '0;
    grant          = '0;
    reserved       = (cycle % RESERVE_EVERY) == 0;
    issue_injected = 1'b0;
    issue_far      = 1'b0;
    input_slot     = rst_n && (issue_count != 0 || issue_busy || input_draw);
    pick           = -1;
    if (rst_n && eng.req != '0 && (reserved || !input_slot)) begin
      for (int step = 0; step < ENGINES; step++) begin
        int e;
        e = (int'(engine_rr) + step) % ENGINES;
        if (pick < 0 && eng.req[e]) begin
          pick = e;
        end
      end
    end
    if (pick >= 0) begin
      grant[pick]  = 1'b1;
      issue.valid  = 1'b1;
      issue.kind   = SLOT_ENGINE;
      issue.engine = gob_engine_e'(pick);
      issue.eng    = eng.cmd[pick];
    end else if (input_slot) begin
      issue.valid   = 1'b1;
      issue.kind    = SLOT_EVENT;
      issue.tracked = 1'b1;
      if (issue_count != 0) begin
        issue_injected      = 1'b1;
        issue.book          = issue_head.book;
        issue.side          = issue_head.side;
        issue.evt.side      = issue_head.side;
        issue.offset        = issue_head.offset;
        issue_far           = issue_head.far_write;
        issue.lvl_qty       = issue_head.level.qty;
        issue.evt.order_id  = 64'(issue_head.level.count);
        issue.evt.seq       = issue_head.seq;
        issue.evt.etype     = issue_head.clear ? EV_CLEAR : issue_head.live ? EV_LIVE : EV_ADD;
        issue.park_queue    = issue_head.queue;
        issue.evt.locate    = LOCATE_W'(issue_head.book + 100);
        issue.evt.timestamp = 64'(cycle);
      end else begin
        issue.book     = BOOK_W'(NUM_BOOKS - 1);
        issue.side     = cycle[0];
        issue.evt.side = cycle[0];
        issue.offset   = OFFSET_W'(cycle);
      end
    end
  end

  assign eng.gnt = grant;

  // Take the input settings at the falling edge, so that a step of the test never changes a
  // grant in the cycle the unit samples it
  always @(negedge clk) begin
    issue_busy  <= input_busy;
    issue_count <= inject_count;
    issue_head  <= inject_head;
  end

  // Advance the slots one stage a cycle, with the far write marks beside them
  gob_slot_t stages    [2:STAGES];
  logic      far_stages[2:STAGES];

  always @(posedge clk) begin
    stages[2]     <= rst_n ? issue : '0;
    far_stages[2] <= rst_n && issue_far;
    for (int stage = 3; stage <= STAGES; stage++) begin
      stages[stage]     <= rst_n ? stages[stage-1] : '0;
      far_stages[stage] <= rst_n && far_stages[stage-1];
    end
  end

  always_comb begin
    pipe.s[1] = issue;
    for (int stage = 2; stage <= STAGES; stage++) begin
      pipe.s[stage] = stages[stage];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_rr <= '0;
    end else if (grant != '0) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (grant[e]) begin
          engine_rr <= 2'(e + 1);
        end
      end
    end
    input_draw <= $urandom_range(99) < input_rate;
    if (rst_n && issue_injected) begin
      void'(injected.pop_front());
      inject_count = injected.size();
      if (inject_count != 0) begin
        inject_head = injected[0];
      end
    end
  end

  // Cycle count
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Level rows: read at S8, row at S10, write at S11
  logic [LVL_ROW_W-1:0] row_s9;
  logic [LVL_ROW_W-1:0] row_s10;

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[8];
    if (slot.valid && slot.kind == SLOT_ENGINE && slot.eng.lvl_re) begin
      row_key_t key;
      key = {slot.eng.book, slot.eng.side, slot.eng.rrow};
      row_s9 <= level_rows.exists(key) ? level_rows[key] : '0;
    end
    row_s10 <= row_s9;
  end

  assign lvl.rdata  = row_s10;
  assign lvl.rvalid = pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE && pipe.s[10].eng.lvl_re;

  // Fill rows on the second port: read at S8, row at S10
  logic [LVL_ROW_W-1:0] fill_s9;
  logic [LVL_ROW_W-1:0] fill_s10;

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[8];
    if (slot.valid && slot.kind == SLOT_ENGINE && slot.eng.fill_re) begin
      row_key_t key;
      key = {slot.eng.book, slot.eng.side, slot.eng.fill_row};
      if (slot.eng.lvl_re && slot.eng.rrow == slot.eng.fill_row) begin
        $error("fill read of book %0d row %0d, which the slot also moves", slot.eng.book,
               slot.eng.fill_row);
        errors++;
      end
      fill_s9 <= level_rows.exists(key) ? level_rows[key] : '0;
    end
    fill_s10 <= fill_s9;
  end

  assign lvl.fill_data = fill_s10;
  assign lvl.fill_valid = pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE &&
      pipe.s[10].eng.fill_re;

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[11];
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.lvl_we) begin
      row_key_t key;
      key = {slot.eng.book, slot.eng.side, slot.eng.wrow};
      if (!book_bound(int'(slot.eng.book))) begin
        $error("level row write for book %0d, which is not claimed", slot.eng.book);
        errors++;
      end
      level_rows[key] = lvl.wdata;
    end
  end

  // A slot of the book between S4 and S14
  function automatic bit in_flight(input logic [BOOK_W-1:0] book);
    for (int stage = 4; stage <= STAGES; stage++) begin
      if (pipe.s[stage].valid && pipe.s[stage].tracked && pipe.s[stage].book == book) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit book_bound(input int book);
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if (claim_bound[q] && claim_book_q[q] == BOOK_W'(book)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Bitmap row: ring bits with one summary bit per word above them
  function automatic logic [BM_ROW_W-1:0] bitmap_row(input logic [WIN_TICKS-1:0] ring);
    logic [BM_ROW_W-1:0] row;
    row                = '0;
    row[WIN_TICKS-1:0] = ring;
    for (int word = 0; word < BM_WORDS; word++) begin
      row[BM_WORDS*BM_WORD_W+word] = ring[word*BM_WORD_W+:BM_WORD_W] != '0;
    end
    return row;
  endfunction

  function automatic bit side_write(input gob_slot_t slot);
    return slot.valid && slot.kind == SLOT_ENGINE &&
        (slot.eng.side_we || slot.eng.side_zero || slot.eng.pull_merge);
  endfunction

  // Slot order that the side stage needs from the engines
  always @(posedge clk) begin
    gob_slot_t now_slot;
    gob_slot_t ahead;
    now_slot = pipe.s[1];
    ahead    = pipe.s[2];
    if (rst_n && now_slot.valid && now_slot.kind == SLOT_ENGINE && now_slot.eng.side_re) begin
      for (int k = 2; k <= 9; k++) begin
        if (side_write(pipe.s[k]) && pipe.s[k].eng.book == now_slot.eng.book) begin
          $error("side read of book %0d only %0d slots after a side write", now_slot.eng.book,
                 k - 1);
          errors++;
        end
      end
    end
    if (rst_n && now_slot.valid && ahead.valid && ahead.kind == SLOT_ENGINE &&
        (ahead.eng.side_we || ahead.eng.side_zero)) begin
      logic [BOOK_W-1:0] book;
      logic              side;
      book = (now_slot.kind == SLOT_ENGINE) ? now_slot.eng.book : now_slot.book;
      side = (now_slot.kind == SLOT_ENGINE) ? now_slot.eng.side : now_slot.side;
      if (book == ahead.eng.book && (side == ahead.eng.side || ahead.eng.side_zero)) begin
        $error("slot of book %0d side %0d right after its side write", book, side);
        errors++;
      end
    end
    if (rst_n && now_slot.valid && now_slot.kind == SLOT_ENGINE && now_slot.eng.pull_merge) begin
      if ((int'(dut.u_engine0.state) >= 3 && dut.u_engine0.book == now_slot.eng.book) ||
          (int'(dut.u_engine1.state) >= 3 && dut.u_engine1.book == now_slot.eng.book)) begin
        $error("pull merge of book %0d while an engine recenters it", now_slot.eng.book);
        errors++;
      end
    end
  end

  // Side state: read at S4 and shown at S6, window and bitmap written at S12
  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[5];
    rc.st_valid <= rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.side_re;
    if (slot.valid && slot.kind == SLOT_ENGINE && slot.eng.side_re) begin
      for (int side = 0; side < 2; side++) begin
        int best;
        best = -1;
        foreach (truth[key]) begin
          if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == slot.eng.book && key[OFFSET_W] == 1'(side)) begin
            if (best < 0 || better(1'(side), int'(key[OFFSET_W-1:0]), best)) begin
              best = int'(key[OFFSET_W-1:0]);
            end
          end
        end
        rc.st_win_bucket[side] <= win[side][slot.eng.book];
        rc.st_bitmap[side]     <= bitmap_row(bits[side][slot.eng.book]);
        rc.st_best_valid[side] <= best >= 0 && !cache_empty[side][slot.eng.book];
        rc.st_best[side]       <= OFFSET_W'((best < 0) ? 0 : best);
        begin
          int levels[$];
          levels = side_levels(int'(slot.eng.book), 1'(side));
          rc.st_tail_valid[side] <= levels.size() != 0 && !cache_empty[side][slot.eng.book];
          rc.st_tail[side] <= (levels.size() == 0) ? '0 :
              OFFSET_W'(levels[(cache_size[side][slot.eng.book] < levels.size()) ?
                               cache_size[side][slot.eng.book] - 1 : levels.size() - 1]);
        end
      end
    end
  end

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[12];
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.side_we) begin
      win[slot.eng.side][slot.eng.book]  <= rc.wr_win_bucket;
      bits[slot.eng.side][slot.eng.book] <= rc.wr_bitmap[WIN_TICKS-1:0];
      for (int word = 0; word < BM_WORDS; word++) begin
        if (rc.wr_bitmap[BM_WORDS*BM_WORD_W+word] != (rc.wr_bitmap[word*BM_WORD_W+:BM_WORD_W] != '0)) begin
          $error("bitmap summary bit %0d of book %0d is wrong", word, slot.eng.book);
          errors++;
        end
      end
    end
  end

  // Offsets of a side's levels, best first
  function automatic void sort_levels(ref int levels[$], input logic side);
    levels.sort() with (rank(side, item));
  endfunction

  function automatic int_queue_t side_levels(input int book, input logic side);
    int levels[$];
    foreach (truth[key]) begin
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side) begin
        levels.push_back(int'(key[OFFSET_W-1:0]));
      end
    end
    sort_levels(levels, side);
    return levels;
  endfunction

  // Release fill: the side_we slot lists the levels of the new window past the cache tail, best
  // first, up to PULL_LEVELS. The list is taken at S11 and checked with the window written at S12.
  int                            fills;
  int                            fill_errors;
  int                            fill_levels;
  int                            fill_slots;
  logic                          fill_seen;
  gob_pulled_t [PULL_LEVELS-1:0] fill_list;
  logic        [   OFFSET_W-1:0] fill_from;
  logic                          fill_tail_valid[2][NUM_BOOKS];
  logic        [   OFFSET_W-1:0] fill_tail      [2][NUM_BOOKS];

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[6];
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.side_re && rc.st_valid) begin
      fill_tail_valid[slot.eng.side][slot.eng.book] <= rc.st_tail_valid[slot.eng.side];
      fill_tail[slot.eng.side][slot.eng.book]       <= rc.st_tail[slot.eng.side];
    end
  end

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[11];
    fill_seen <= 1'b0;
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.side_we) begin
      if (!rc.merge_fill) begin
        $error("side write of book %0d side %0d without its fill list", slot.eng.book,
               slot.eng.side);
        errors++;
      end
      fill_seen <= 1'b1;
      fill_list <= rc.merge_level;
      fill_from <= rc.merge_from;
    end else if (rst_n && rc.merge_fill) begin
      $error("fill list outside a side write");
      errors++;
    end
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.fill_re && !slot.eng.lvl_we &&
        !slot.eng.side_we) begin
      fill_slots++;
    end
  end

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[12];
    if (rst_n && fill_seen) begin
      check_fill(int'(slot.eng.book), slot.eng.side, int'(rc.wr_win_bucket));
    end
  end

  task automatic check_fill(input int book, input logic side, input int start);
    int levels[$];
    int expect_offsets[$];
    int from;
    int bad;
    bad = 0;
    levels = side_levels(book, side);
    from = fill_tail_valid[side][book] ? int'(fill_tail[side][book]) :
        (side == SIDE_ASK) ? 0 : RANGE_TICKS - 1;
    foreach (levels[k]) begin
      if (in_window(
              start, levels[k]
          ) && (!fill_tail_valid[side][book] || rank(
              side, levels[k]
          ) > rank(
              side, from
          ))) begin
        expect_offsets.push_back(levels[k]);
      end
    end
    if (int'(fill_from) != from) begin
      $error("fill of book %0d side %0d follows offset %0d, expected %0d", book, side, fill_from,
             from);
      bad++;
    end
    for (int k = 0; k < PULL_LEVELS; k++) begin
      if (k < expect_offsets.size()) begin
        if (!fill_list[k].valid || int'(fill_list[k].offset) != expect_offsets[k] ||
            fill_list[k].value != truth[key_of(
                book, side, expect_offsets[k]
            )]) begin
          $error(
              "fill of book %0d side %0d level %0d: got valid %0d offset %0d qty %0d, expected offset %0d qty %0d",
              book, side, k, fill_list[k].valid, fill_list[k].offset, fill_list[k].value.qty,
              expect_offsets[k], truth[key_of(book, side, expect_offsets[k])].qty);
          bad++;
        end
      end else if (fill_list[k].valid) begin
        $error("fill of book %0d side %0d lists level %0d at offset %0d past the window's levels",
               book, side, k, fill_list[k].offset);
        bad++;
      end
    end
    fills++;
    fill_levels += (expect_offsets.size() < PULL_LEVELS) ? expect_offsets.size() : PULL_LEVELS;
    fill_errors += bad;
    errors += bad;
  endtask

  // Book claims: grant after a few cycles to a free queue, then quiet after the drain
  always @(posedge clk) begin
    if (!rst_n) begin
      claim.claim_gnt <= '0;
      claim.quiet     <= '0;
      claim_granted   <= '0;
      for (int q = 0; q < PARK_QUEUES; q++) begin
        claim_bound[q] <= 1'b0;
        quiet_wait[q]  <= 0;
      end
      claim_delay[0] <= 0;
      claim_delay[1] <= 0;
    end else begin
      int bound;
      bound = 0;
      for (int q = 0; q < PARK_QUEUES; q++) begin
        if (claim_bound[q]) begin
          bound++;
        end
        if (claim.release_queue[q]) begin
          if (!claim_bound[q]) begin
            $error("queue %0d released while free", q);
            errors++;
          end
          claim_bound[q] <= 1'b0;
          claim.quiet[q] <= 1'b0;
        end else if (claim_bound[q] && quiet_wait[q] > 0) begin
          quiet_wait[q] <= quiet_wait[q] - 1;
        end else if (claim_bound[q]) begin
          claim.quiet[q] <= !in_flight(claim_book_q[q]);
        end
        if (claim_bound[q] && issue.valid && issue.kind == SLOT_EVENT && issue.book == claim_book_q[q]) begin
          $error("an event of book %0d issued while the book is claimed", claim_book_q[q]);
          errors++;
        end
      end
      claim.claim_gnt <= '0;
      for (int e = 0; e < 2; e++) begin
        if (!claim.claim_req[e]) begin
          claim_granted[e] <= 1'b0;
          claim_delay[e]   <= $urandom_range(6);
        end else if (claim_delay[e] > 0) begin
          claim_delay[e] <= claim_delay[e] - 1;
        end else if (!claim_granted[e] && bound < queues_free && !book_bound(
                int'(claim.claim_book[e])
            )) begin
          int free;
          free = -1;
          for (int q = PARK_QUEUES - 1; q >= 0; q--) begin
            if (!claim_bound[q] && !claim.release_queue[q]) begin
              free = q;
            end
          end
          if (free >= 0) begin
            claim_bound[free]    <= 1'b1;
            claim_book_q[free]   <= claim.claim_book[e];
            quiet_wait[free]     <= $urandom_range(20);
            claim.quiet[free]    <= 1'b0;
            claim.claim_queue[e] <= PARK_Q_W'(free);
            claim.claim_gnt[e]   <= 1'b1;
            claim_granted[e]     <= 1'b1;
            bound++;
            break;
          end
        end
      end
    end
  end

  // Epochs for the engines' far requests
  assign bookst.rc_epoch = epochs[bookst.rc_book];

  // Far ports: one request a cycle on the engine copy, recentering prior pulls
  always_comb begin
    far_gnt = '0;
    if (far_rc0.req && (!far_rc1.req || !far_turn)) begin
      far_gnt[0] = 1'b1;
    end else if (far_rc1.req) begin
      far_gnt[1] = 1'b1;
    end else if (far_pull.req) begin
      far_gnt[2] = 1'b1;
    end
  end

  assign far_rc0.gnt  = far_gnt[0];
  assign far_rc1.gnt  = far_gnt[1];
  assign far_pull.gnt = far_gnt[2];

  task automatic drive_rsp(input int port, output logic valid, output far_rsp_t rsp);
    valid = far_rsp[port].size() != 0 && far_rsp[port][0].due <= cycle + 1;
    rsp   = valid ? far_rsp[port][0] : '{default: '0};
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 3; port++) begin
        far_rsp[port].delete();
      end
      far_later.delete();
      far_turn           <= 1'b0;
      far_rc0.rsp_valid  <= 1'b0;
      far_rc1.rsp_valid  <= 1'b0;
      far_pull.rsp_valid <= 1'b0;
    end else begin
      logic     valid;
      far_rsp_t rsp;

      // Retire the responses shown in this cycle
      if (far_rc0.rsp_valid) void'(far_rsp[0].pop_front());
      if (far_rc1.rsp_valid) void'(far_rsp[1].pop_front());
      if (far_pull.rsp_valid) void'(far_rsp[2].pop_front());

      // Hold each granted request for its execution
      if (far_gnt[0]) begin
        far_later.push_back('{0, cycle, far_rc0.op, int'(far_rc0.book), far_rc0.side, far_rc0.epoch,
                            int'(far_rc0.offset), far_rc0.level, far_rc0.toward_high});
        far_turn <= 1'b1;
      end
      if (far_gnt[1]) begin
        far_later.push_back('{1, cycle, far_rc1.op, int'(far_rc1.book), far_rc1.side, far_rc1.epoch,
                            int'(far_rc1.offset), far_rc1.level, far_rc1.toward_high});
        far_turn <= 1'b0;
      end
      if (far_gnt[2]) begin
        if (far_pull.op == FAR_INSERT || far_pull.op == FAR_DELETE) begin
          $error("pull engine writes the far store");
          errors++;
        end
        far_later.push_back('{2, cycle, far_pull.op, int'(far_pull.book), far_pull.side,
                            far_pull.epoch, int'(far_pull.offset), far_pull.level,
                            far_pull.toward_high});
      end

      // Present the next responses
      drive_rsp(0, valid, rsp);
      far_rc0.rsp_valid <= valid;
      far_rc0.rsp_hit <= rsp.hit;
      far_rc0.rsp_level <= rsp.level;
      far_rc0.rsp_full <= rsp.full;
      far_rc0.rsp_found <= rsp.found;
      far_rc0.rsp_bucket <= rsp.bucket;
      far_rc0.rsp_count <= rsp.count;
      drive_rsp(1, valid, rsp);
      far_rc1.rsp_valid <= valid;
      far_rc1.rsp_hit <= rsp.hit;
      far_rc1.rsp_level <= rsp.level;
      far_rc1.rsp_full <= rsp.full;
      far_rc1.rsp_found <= rsp.found;
      far_rc1.rsp_bucket <= rsp.bucket;
      far_rc1.rsp_count <= rsp.count;
      drive_rsp(2, valid, rsp);
      far_pull.rsp_valid <= valid;
      far_pull.rsp_hit <= rsp.hit;
      far_pull.rsp_level <= rsp.level;
      far_pull.rsp_full <= rsp.full;
      far_pull.rsp_found <= rsp.found;
      far_pull.rsp_bucket <= rsp.bucket;
      far_pull.rsp_count <= rsp.count;
    end
  end

  // Main far writes at S11, applied ahead of the engine requests granted a cycle earlier
  always_comb begin
    gob_slot_t slot;
    slot              = pipe.s[11];
    far_mon.wr        = slot.valid && slot.kind == SLOT_EVENT && far_stages[11];
    far_mon.new_level = {slot.lvl_qty, CNT_W'(slot.evt.order_id)};
    far_mon.full      = 1'b0;
  end

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[11];
    #0;
    if (rst_n && far_mon.wr) begin
      key_t       key;
      gob_level_t level;
      key   = key_of(int'(slot.book), slot.side, int'(slot.offset));
      level = far_mon.new_level;
      if (level == '0 && far_store.exists(key)) begin
        pull_removals++;
      end
      far_put(int'(slot.book), slot.side, int'(slot.offset), level);
      if (level == '0) begin
        truth.delete(key);
      end else begin
        truth[key] = level;
      end
    end

    // Run the requests granted a cycle ago, which see this cycle's main write
    while (rst_n && far_later.size() != 0 && far_later[0].granted < cycle) begin
      far_req_t request;
      request = far_later.pop_front();
      far_rsp[request.port].push_back(far_execute(
                                      request.op,
                                      request.book,
                                      request.side,
                                      request.epoch,
                                      request.offset,
                                      request.level,
                                      request.toward_high,
                                      request.port == 2,
                                      request.granted
                                      ));
    end
  end

  // Results at the ports
  always @(posedge clk) begin
    if (rst_n) begin
      if (bookst.rc_stale) begin
        stale_count[bookst.rc_stale_book]++;
      end
      if (stat.trig_wait) begin
        trig_waits++;
      end
      if (stat.slide_done) begin
        slides++;
      end
      if (stat.jump_done) begin
        jumps++;
      end
      for (int q = 0; q < PARK_QUEUES; q++) begin
        if (claim.release_queue[q]) begin
          done_count[claim_book_q[q]]++;
          release_cycle[claim_book_q[q]] = cycle;
          last_cycles[claim_book_q[q]] = (stat.slide_done || stat.jump_done) ? int'(stat.rc_cycles) : 0;
        end
      end
    end
  end

  // Latest event of each side, for the header of a held view. A CLEAR is an event of neither side.
  logic [SEQ_W-1:0] last_seq[2][NUM_BOOKS];

  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[12];
    if (rst_n && slot.valid && slot.tracked && slot.kind == SLOT_EVENT &&
        slot.evt.etype != EV_CLEAR) begin
      if (slot.evt.etype == EV_LIVE) begin
        last_seq[SIDE_BID][slot.book] <= slot.evt.seq;
        last_seq[SIDE_ASK][slot.book] <= slot.evt.seq;
      end else begin
        last_seq[slot.evt.side][slot.book] <= slot.evt.seq;
      end

      // A slot that holds a side with a request is that side's latest event, as a change of
      // book state is for the side it does not name
      if (rc.pull_req && rc.pull_wait && rc.pull_book == slot.book) begin
        last_seq[rc.pull_side][slot.book] <= slot.evt.seq;
      end
      if (rc.pull_second_req && rc.pull_book == slot.book) begin
        last_seq[!rc.pull_side][slot.book] <= slot.evt.seq;
      end
    end
  end

  // Cycles in which each park queue's CLEAR was held, in all and by the backlog
  int hold_cycles  [PARK_QUEUES];
  int backlog_holds[PARK_QUEUES];

  always @(posedge clk) begin
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if (rst_n && bookst.clear_hold[q]) begin
        hold_cycles[q]++;
      end
      if (rst_n && dut.u_pull.u_queue.backlog_hold[q]) begin
        backlog_holds[q]++;
      end
    end
  end

  // Merges at S11 of the pull engine's slot
  always @(posedge clk) begin
    gob_slot_t slot;
    slot = pipe.s[11];
    if (rst_n && slot.valid && slot.kind == SLOT_ENGINE && slot.eng.pull_merge) begin
      merges++;
      merged        <= rc.merge_level;
      merged_held   <= rc.merge_held;
      merged_seq    <= rc.merge_seq;
      merged_locate <= rc.merge_locate;
      merged_book   <= slot.eng.book;
      merged_side   <= slot.eng.side;
      merged_from   <= rc.merge_from;
      side_merges[{slot.eng.side, slot.eng.book}]++;
      begin
        int start;
        start = pull_from_of[slot.eng.side][slot.eng.book];
        if (pull_from_alt[slot.eng.side][slot.eng.book] >= 0 &&
            rc.merge_from == OFFSET_W'(pull_from_alt[slot.eng.side][slot.eng.book])) begin
          start = pull_from_alt[slot.eng.side][slot.eng.book];
        end
        if (rc.merge_from != OFFSET_W'(start)) begin
          $error("merge of book %0d side %0d follows offset %0d, expected %0d", slot.eng.book,
                 slot.eng.side, rc.merge_from, start);
          merge_errors++;
          errors++;
        end
        check_merge(int'(slot.eng.book), slot.eng.side, start, rc.merge_level);
      end
      if (rc.merge_held) begin
        gob_slot_t             ahead;
        logic      [SEQ_W-1:0] expect_seq;
        held_merges[{slot.eng.side, slot.eng.book}]++;
        ahead      = pipe.s[12];
        expect_seq = last_seq[slot.eng.side][slot.eng.book];
        if (ahead.valid && ahead.tracked && ahead.kind == SLOT_EVENT && ahead.book == slot.eng.book &&
            ahead.evt.etype != EV_CLEAR &&
            (ahead.evt.side == slot.eng.side || ahead.evt.etype == EV_LIVE ||
             (rc.pull_req && rc.pull_wait && rc.pull_side == slot.eng.side) ||
             (rc.pull_second_req && rc.pull_side != slot.eng.side))) begin
          expect_seq = ahead.evt.seq;
        end
        if (rc.merge_seq != expect_seq || rc.merge_locate != LOCATE_W'(slot.eng.book + 100)) begin
          $error("held merge of book %0d side %0d carries sequence %0d, expected %0d",
                 slot.eng.book, slot.eng.side, rc.merge_seq, expect_seq);
          errors++;
        end
      end
    end
  end

  // Expected merge: the far levels past the pull's start, best first. A start at the best end
  // of the range comes from an empty cache and takes the level there too. A side with two
  // requests in flight may merge from either start, when the test allows both.

  function automatic void check_merge(input int book, input logic side, input int start,
                                      input gob_pulled_t [PULL_LEVELS-1:0] levels);
    int expect_offsets[$];
    int shown;
    foreach (far_store[key]) begin
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side && (rank(
              side, int'(key[OFFSET_W-1:0])
          ) > rank(
              side, start
          ) || rank(
              side, start
          ) == 0)) begin
        expect_offsets.push_back(int'(key[OFFSET_W-1:0]));
      end
    end
    expect_offsets.sort() with (rank(side, item));
    shown = 0;
    for (int k = 0; k < PULL_LEVELS; k++) begin
      if (levels[k].valid) begin
        shown++;
      end
    end
    if (shown < expect_offsets.size() && shown < PULL_LEVELS) begin
      if (pull_removals == 0) begin
        $error("merge of book %0d side %0d shows %0d levels of %0d", book, side, shown,
               expect_offsets.size());
        merge_errors++;
        errors++;
      end else begin
        short_merges++;
      end
    end
    pull_removals = 0;
    for (int k = 0; k < shown; k++) begin
      if (k < expect_offsets.size()) begin
        if (!levels[k].valid || int'(levels[k].offset) != expect_offsets[k] ||
            levels[k].value != far_store[key_of(
                book, side, expect_offsets[k]
            )]) begin
          $error(
              "merge of book %0d side %0d level %0d: got valid %0d offset %0d qty %0d, expected offset %0d qty %0d",
              book, side, k, levels[k].valid, levels[k].offset, levels[k].value.qty,
              expect_offsets[k], far_store[key_of(book, side, expect_offsets[k])].qty);
          merge_errors++;
          errors++;
        end
      end else if (levels[k].valid) begin
        $error("merge of book %0d side %0d carries level %0d at offset %0d past the far levels",
               book, side, k, levels[k].offset);
        merge_errors++;
        errors++;
      end
    end
  endfunction

  // Test steps

  function automatic gob_level_t random_level();
    gob_level_t level;
    level.qty   = QTY_W'($urandom_range(1000, 1));
    level.count = CNT_W'($urandom_range(5, 1));
    return level;
  endfunction

  // Place a side with its window and levels, each in the store the window selects
  task automatic place_side(input int book, input logic side, input int start,
                            input int offsets[$]);
    key_t keys[$];
    foreach (truth[key]) begin
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side) begin
        keys.push_back(key);
      end
    end
    foreach (keys[k]) begin
      truth.delete(keys[k]);
      far_put(book, side, int'(keys[k][OFFSET_W-1:0]), '0);
    end
    for (int ring = 0; ring < WIN_TICKS; ring++) begin
      row_put(book, side, ring, '0);
    end
    win[side][book]         = bucket_t'(start);
    cache_empty[side][book] = 1'b0;
    cache_size[side][book]  = $urandom_range(PULL_LEVELS, 1);
    foreach (offsets[k]) begin
      gob_level_t level;
      level = random_level();
      truth[key_of(book, side, offsets[k])] = level;
      if (in_window(start, offsets[k])) begin
        row_put(book, side, offsets[k], level);
      end else begin
        far_put(book, side, offsets[k], level);
      end
    end
  endtask

  // Offsets of a whole bucket, or of every few ticks of it
  function automatic void add_bucket(ref int offsets[$], input int bucket, input int step);
    for (int tick = 0; tick < BUCKET_TICKS; tick += step) begin
      offsets.push_back(bucket * BUCKET_TICKS + tick);
    end
  endfunction

  task automatic trigger(input int book, input logic side, input logic jump);
    @(negedge clk);
    rc.trig      = 1'b1;
    rc.trig_book = BOOK_W'(book);
    rc.trig_side = side;
    rc.trig_jump = jump;
    @(negedge clk);
    rc.trig = 1'b0;
  endtask

  // Window start a recenter must reach, from the levels and the placement rule
  function automatic int expected_start(input int book, input logic side);
    int best;
    int start;
    int position;
    int last;
    best  = -1;
    start = int'(win[side][book]);
    last  = int'(LAST_BUCKET);
    foreach (truth[key]) begin
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side) begin
        if (best < 0 || better(side, int'(key[OFFSET_W-1:0]), best)) begin
          best = int'(key[OFFSET_W-1:0]);
        end
      end
    end
    if (best < 0) begin
      return start;
    end
    if (cache_empty[side][book]) begin
      if (bits[side][book] != '0) begin
        return start;
      end
      best = -1;
      foreach (far_store[key]) begin
        if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side) begin
          if (best < 0 || better(side, int'(key[OFFSET_W-1:0]), best)) begin
            best = int'(key[OFFSET_W-1:0]);
          end
        end
      end
      if (best < 0) begin
        return start;
      end
    end
    position = best / BUCKET_TICKS - start;
    if (position == 1 || position == 2) begin
      return start;
    end else if (position == 0) begin
      start = start - 1;
    end else if (position == 3) begin
      start = start + 1;
    end else begin
      start = best / BUCKET_TICKS - ((side == SIDE_ASK) ? 1 : 2);
    end
    return (start < 0) ? 0 : (start > last) ? last : start;
  endfunction

  // Every level where the window says, values intact, bitmap right
  task automatic check_side(input int book, input logic side, input int start, input string name);
    int bad;
    int far_levels;
    bad = 0;
    if (int'(win[side][book]) != start) begin
      $error("%s: window of book %0d side %0d starts at bucket %0d, expected %0d", name, book,
             side, win[side][book], start);
      bad++;
    end
    foreach (dropped[k]) begin
      truth.delete(dropped[k]);
    end
    dropped.delete();
    foreach (truth[key]) begin
      int offset;
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] != BOOK_W'(book) || key[OFFSET_W] != side) continue;
      offset = int'(key[OFFSET_W-1:0]);
      if (in_window(start, offset)) begin
        if (row_level(book, side, offset) != truth[key] || far_store.exists(key)) begin
          $error("%s: level %0d of book %0d side %0d not in its ring row (qty %0d, far %0d)", name,
                 offset, book, side, row_level(book, side, offset).qty, far_store.exists(key));
          bad++;
        end
      end else begin
        if (!far_store.exists(key) || far_store[key] != truth[key]) begin
          $error("%s: level %0d of book %0d side %0d not in the far store", name, offset, book,
                 side);
          bad++;
        end
        if (better(
                side, offset, start * BUCKET_TICKS + ((side == SIDE_ASK) ? 0 : WIN_TICKS - 1)
            )) begin
          $error("%s: far level %0d of book %0d side %0d lies on the better side of the window",
                 name, offset, book, side);
          bad++;
        end
      end
    end
    far_levels = 0;
    foreach (far_store[key]) begin
      if (key[BOOK_W+OFFSET_W:OFFSET_W+1] != BOOK_W'(book) || key[OFFSET_W] != side) continue;
      far_levels++;
      if (!truth.exists(key)) begin
        $error("%s: far store holds level %0d of book %0d side %0d, which does not exist", name,
               key[OFFSET_W-1:0], book, side);
        bad++;
      end
    end
    for (int bucket = 0; bucket < FAR_BUCKETS; bucket++) begin
      int levels;
      levels = 0;
      foreach (far_store[key]) begin
        if (key[BOOK_W+OFFSET_W:OFFSET_W+1] == BOOK_W'(book) && key[OFFSET_W] == side &&
            int'(key[OFFSET_W-1:0]) / FAR_BUCKET_TICKS == bucket) begin
          levels++;
        end
      end
      if (levels != far_count(book, side, bucket)) begin
        $error("%s: far bucket %0d of book %0d side %0d counts %0d levels, holds %0d", name,
               bucket, book, side, far_count(book, side, bucket), levels);
        bad++;
      end
    end
    for (int ring = 0; ring < WIN_TICKS; ring++) begin
      int         offset;
      gob_level_t level;
      offset = start * BUCKET_TICKS + ((ring - start * BUCKET_TICKS) % WIN_TICKS + WIN_TICKS) % WIN_TICKS;
      level = truth.exists(key_of(book, side, offset)) ? truth[key_of(book, side, offset)] : '0;
      if (row_level(book, side, offset) != level) begin
        $error("%s: ring position %0d of book %0d side %0d holds qty %0d, expected %0d", name,
               ring, book, side, row_level(book, side, offset).qty, level.qty);
        bad++;
      end
      if (bits[side][book][ring] != (level != '0)) begin
        $error("%s: bitmap bit %0d of book %0d side %0d is %0d", name, ring, book, side,
               bits[side][book][ring]);
        bad++;
      end
    end
    if (bad == 0 && !quiet_checks) begin
      $display("  %s: book %0d side %0d window at bucket %0d, %0d far levels, all in place", name,
               book, side, start, far_levels);
    end
    errors += bad;
  endtask

  task automatic check_side_quiet(input int book, input logic side, input int start,
                                  input string name);
    quiet_checks = 1'b1;
    check_side(book, side, start, name);
    quiet_checks = 1'b0;
  endtask

  task automatic wait_done(input int book, input int count, input string name);
    longint start;
    start = cycle;
    while (done_count[book] < count) begin
      @(posedge clk);
      if (cycle - start > RUN_TIMEOUT) begin
        $error("%s: book %0d not released after %0d cycles", name, book, RUN_TIMEOUT);
        errors++;
        return;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  // Run one recenter and check it, with its time against a limit
  task automatic recenter(input int book, input logic side, input logic jump, input int limit,
                          input string name);
    int prior;
    int start;
    start = expected_start(book, side);
    prior = done_count[book];
    trigger(book, side, jump);
    wait_done(book, prior + 1, name);
    check_side(book, side, start, name);
    if (limit > 0) begin
      $display("  %s: %0d cycles from trigger to release (limit %0d)", name, last_cycles[book],
               limit);
      if (last_cycles[book] > limit) begin
        $error("%s: took %0d cycles, over the limit of %0d", name, last_cycles[book], limit);
        errors++;
      end
    end
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    rc.trig = 1'b0;
    rc.pull_req = 1'b0;
    rc.pull_wait = 1'b0;
    rc.pull_second_req = 1'b0;
    injected.delete();
    inject_count = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic check_idle(input string name);
    repeat (30) @(posedge clk);
    if (eng.req != '0 || claim.claim_req != '0 || far_rc0.req || far_rc1.req || far_pull.req) begin
      $error("%s: requests left after reset (slots %b, claims %b)", name, eng.req, claim.claim_req);
      errors++;
    end else begin
      $display("  %s: no request left after reset", name);
    end
  endtask

  // Scenarios

  task automatic run_slides();
    int offsets[$];
    int start;
    $display("slides up and down on both sides");
    start   = 40;

    // Bid best in the top bucket: the bottom bucket leaves for the far store
    offsets = {};
    add_bucket(offsets, start, 1);
    add_bucket(offsets, start + 1, 3);
    add_bucket(offsets, start + 3, 7);
    add_bucket(offsets, start - 2, 5);
    place_side(1, SIDE_BID, start, offsets);
    recenter(1, SIDE_BID, 1'b0, SLIDE_LIMIT, "bid slide up");

    // Bid best in the bottom bucket: the bucket below enters from the far store
    offsets = {};
    add_bucket(offsets, start, 2);
    add_bucket(offsets, start - 1, 1);
    add_bucket(offsets, start - 3, 9);
    place_side(2, SIDE_BID, start, offsets);
    recenter(2, SIDE_BID, 1'b0, SLIDE_LIMIT, "bid slide down");

    // Ask best in the bottom bucket
    offsets = {};
    add_bucket(offsets, start, 4);
    add_bucket(offsets, start + 3, 1);
    add_bucket(offsets, start + 5, 2);
    place_side(3, SIDE_ASK, start, offsets);
    recenter(3, SIDE_ASK, 1'b0, SLIDE_LIMIT, "ask slide down");

    // Ask best in the top bucket
    offsets = {};
    add_bucket(offsets, start + 3, 1);
    add_bucket(offsets, start + 4, 1);
    add_bucket(offsets, start + 6, 3);
    place_side(4, SIDE_ASK, start, offsets);
    recenter(4, SIDE_ASK, 1'b0, SLIDE_LIMIT, "ask slide up");

    // Best already inner: nothing moves
    offsets = {};
    add_bucket(offsets, start + 1, 5);
    place_side(5, SIDE_BID, start, offsets);
    recenter(5, SIDE_BID, 1'b0, 0, "bid inner");

    // At the top of the range the window stays
    offsets = {};
    add_bucket(offsets, int'(LAST_BUCKET) + 3, 1);
    place_side(6, SIDE_BID, int'(LAST_BUCKET), offsets);
    recenter(6, SIDE_BID, 1'b0, 0, "bid at range end");

    // Jumps to both ends of the range, which every window size must reach
    offsets = {RANGE_TICKS - 1, RANGE_TICKS - 2, RANGE_TICKS - 3};
    place_side(6, SIDE_ASK, 60, offsets);
    recenter(6, SIDE_ASK, 1'b1, JUMP_LIMIT, "ask jump to range end");
    if (win[SIDE_ASK][6] != bucket_t'(LAST_BUCKET)) begin
      $error("ask jump to range end: window at bucket %0d, expected %0d", win[SIDE_ASK][6],
             LAST_BUCKET);
      errors++;
    end
    offsets = {0, 1, 3};
    place_side(6, SIDE_BID, 60, offsets);
    recenter(6, SIDE_BID, 1'b1, JUMP_LIMIT, "bid jump to range start");
    if (win[SIDE_BID][6] != '0) begin
      $error("bid jump to range start: window at bucket %0d, expected 0", win[SIDE_BID][6]);
      errors++;
    end
  endtask

  task automatic run_jumps();
    int offsets[$];
    $display("jumps");

    // Empty window with far levels below and an empty cache
    offsets = {};
    add_bucket(offsets, 20, 3);
    add_bucket(offsets, 17, 1);
    add_bucket(offsets, 12, 8);
    place_side(7, SIDE_BID, 60, offsets);
    cache_empty[SIDE_BID][7] = 1'b1;
    recenter(7, SIDE_BID, 1'b1, JUMP_LIMIT, "bid jump, empty window");

    // Window levels with an empty cache stay where they are
    offsets = {};
    add_bucket(offsets, 61, 5);
    add_bucket(offsets, 50, 1);
    place_side(6, SIDE_BID, 60, offsets);
    cache_empty[SIDE_BID][6] = 1'b1;
    recenter(6, SIDE_BID, 1'b1, 0, "bid window without a cached best");

    // The same on the ask side, with the cache holding the far best
    offsets = {};
    add_bucket(offsets, 90, 2);
    add_bucket(offsets, 95, 1);
    place_side(8, SIDE_ASK, 60, offsets);
    recenter(8, SIDE_ASK, 1'b1, JUMP_LIMIT, "ask jump, empty window");

    // An ADD above the bid window
    offsets = {};
    add_bucket(offsets, 40, 1);
    add_bucket(offsets, 41, 2);
    add_bucket(offsets, 42, 4);
    add_bucket(offsets, 43, 1);
    add_bucket(offsets, 30, 6);
    offsets.push_back(50 * BUCKET_TICKS + 7);
    place_side(9, SIDE_BID, 40, offsets);
    recenter(9, SIDE_BID, 1'b1, JUMP_LIMIT, "bid jump, ADD above");

    // An ADD below the ask window, one bucket out
    offsets = {};
    add_bucket(offsets, 40, 2);
    add_bucket(offsets, 42, 1);
    offsets.push_back(39 * BUCKET_TICKS + 3);
    place_side(10, SIDE_ASK, 40, offsets);
    recenter(10, SIDE_ASK, 1'b1, JUMP_LIMIT, "ask jump, ADD below");
  endtask

  // Run one recenter and check that the counters name its move from the state it read
  task automatic counted_move(input int book, input logic side, input logic trig_jump,
                              input logic expect_jump, input string name);
    int slides_before;
    int jumps_before;
    slides_before = slides;
    jumps_before  = jumps;
    recenter(book, side, trig_jump, expect_jump ? JUMP_LIMIT : SLIDE_LIMIT, name);
    if (slides - slides_before != (expect_jump ? 0 : 1) ||
        jumps - jumps_before != (expect_jump ? 1 : 0)) begin
      $error("%s: counted %0d slides and %0d jumps, expected one %s", name, slides - slides_before,
             jumps - jumps_before, expect_jump ? "jump" : "slide");
      errors++;
    end else begin
      $display("  %s: counted as a %s", name, expect_jump ? "jump" : "slide");
    end
  endtask

  // A trigger's jump flag can be out of date by the time the side is read, as when the first
  // half of a REPLACE empties the window and its second half adds next to it
  task automatic run_move_kinds();
    int offsets[$];
    $display("moves counted by the state read");

    // Ask best in the bottom bucket under a jump trigger
    offsets = {};
    add_bucket(offsets, 40, 4);
    add_bucket(offsets, 42, 8);
    add_bucket(offsets, 70, 8);
    place_side(13, SIDE_ASK, 40, offsets);
    counted_move(13, SIDE_ASK, 1'b1, 1'b0, "ask slide under a jump trigger");

    // Bid best in the top bucket under a jump trigger
    offsets = {};
    add_bucket(offsets, 43, 4);
    add_bucket(offsets, 41, 8);
    add_bucket(offsets, 12, 8);
    place_side(13, SIDE_BID, 40, offsets);
    counted_move(13, SIDE_BID, 1'b1, 1'b0, "bid slide under a jump trigger");

    // Ask best below the window under a slide trigger
    offsets = {};
    add_bucket(offsets, 41, 4);
    offsets.push_back(30 * BUCKET_TICKS + 5);
    place_side(14, SIDE_ASK, 40, offsets);
    counted_move(14, SIDE_ASK, 1'b0, 1'b1, "ask jump under a slide trigger");

    // A jump that the range end cuts to one bucket is still a jump
    offsets = {};
    add_bucket(offsets, 2, 4);
    offsets.push_back(3);
    place_side(12, SIDE_ASK, 1, offsets);
    counted_move(12, SIDE_ASK, 1'b1, 1'b1, "ask jump of one bucket at the range start");
  endtask

  task automatic two_jumps(input int book_a, input logic side_a, input int book_b,
                           input logic side_b, input string name);
    two_moves(book_a, side_a, book_b, side_b, 1'b1, JUMP_LIMIT, name);
  endtask

  // Start two recenters a cycle apart and check both
  task automatic two_moves(input int book_a, input logic side_a, input int book_b,
                           input logic side_b, input logic jump, input int limit,
                           input string name);
    int start_a;
    int start_b;
    int prior_a;
    int prior_b;
    start_a = expected_start(book_a, side_a);
    start_b = expected_start(book_b, side_b);
    prior_a = done_count[book_a];
    prior_b = done_count[book_b];
    fork
      trigger(book_a, side_a, jump);
      begin
        @(negedge clk);
        trigger(book_b, side_b, jump);
      end
    join
    wait_done(book_a, prior_a + 1, name);
    wait_done(book_b, prior_b + 1, name);
    check_side(book_a, side_a, start_a, name);
    check_side(book_b, side_b, start_b, name);
    $display("  %s: %0d and %0d cycles from trigger to release (limit %0d)", name,
             last_cycles[book_a], last_cycles[book_b], limit);
    if (last_cycles[book_a] > limit || last_cycles[book_b] > limit) begin
      $error("%s: over the limit of %0d", name, limit);
      errors++;
    end
  endtask

  // Two jumps at once: one pulls three full buckets into an empty window, the other evicts a full
  // window for an ADD far above it
  task automatic place_heavy_jumps(input int book_a, input int book_b);
    int offsets[$];
    offsets = {};
    for (int bucket = 100; bucket < 104; bucket++) add_bucket(offsets, bucket, 1);
    place_side(book_a, SIDE_ASK, 40, offsets);
    cache_empty[SIDE_ASK][book_a] = 1'b1;
    offsets = {};
    for (int bucket = 40; bucket < 44; bucket++) add_bucket(offsets, bucket, 1);
    add_bucket(offsets, 30, 2);
    offsets.push_back(90 * BUCKET_TICKS + 1);
    place_side(book_b, SIDE_BID, 40, offsets);
  endtask

  task automatic run_concurrent();
    $display("two concurrent jumps");
    place_heavy_jumps(11, 12);
    two_jumps(11, SIDE_ASK, 12, SIDE_BID, "concurrent jumps");
  endtask

  // Three triggers at once, and repeats of one of them, with two queues free
  task automatic run_third();
    int offsets[$];
    int starts [3];
    int prior  [3];
    int waits;
    $display("a third trigger while two engines run");
    for (int k = 0; k < 3; k++) begin
      offsets = {};
      add_bucket(offsets, 50, 1);
      add_bucket(offsets, 51, 4);
      add_bucket(offsets, 53, 2);
      place_side(k + 1, SIDE_BID, 50, offsets);
      starts[k] = expected_start(k + 1, SIDE_BID);
      prior[k]  = done_count[k+1];
    end
    queues_free = 1;
    waits = trig_waits;
    trigger(1, SIDE_BID, 1'b0);
    trigger(2, SIDE_BID, 1'b0);
    trigger(3, SIDE_BID, 1'b0);
    trigger(3, SIDE_BID, 1'b0);
    trigger(1, SIDE_BID, 1'b0);
    for (int k = 0; k < 3; k++) begin
      wait_done(k + 1, prior[k] + 1, "third trigger");
    end
    repeat (200) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      check_side(k + 1, SIDE_BID, starts[k], "third trigger");
    end
    if (done_count[3] != prior[2] + 1) begin
      $error("a repeated trigger ran book 3 %0d times", done_count[3] - prior[2]);
      errors++;
    end
    $display("  third trigger: %0d cycles counted waiting", trig_waits - waits);
    if (trig_waits == waits) begin
      $error("third trigger: no waiting cycle counted");
      errors++;
    end
    queues_free = QUEUES_FREE;
  endtask

  // Both sides of one book, then another book: the other book must not wait behind the second
  // side
  task automatic run_both_sides();
    int     offsets     [$];
    int     starts      [3];
    int     priors      [2];
    longint second_side;
    $display("both sides of one book with another book behind");
    offsets = {};
    add_bucket(offsets, 60, 1);
    add_bucket(offsets, 63, 2);
    place_side(1, SIDE_BID, 60, offsets);
    offsets = {};
    add_bucket(offsets, 60, 1);
    add_bucket(offsets, 62, 3);
    place_side(1, SIDE_ASK, 60, offsets);
    offsets = {};
    add_bucket(offsets, 60, 1);
    add_bucket(offsets, 63, 2);
    place_side(2, SIDE_BID, 60, offsets);
    starts[0] = expected_start(1, SIDE_BID);
    starts[1] = expected_start(1, SIDE_ASK);
    starts[2] = expected_start(2, SIDE_BID);
    priors[0] = done_count[1];
    priors[1] = done_count[2];
    trigger(1, SIDE_BID, 1'b0);
    trigger(1, SIDE_ASK, 1'b0);
    trigger(2, SIDE_BID, 1'b0);
    wait_done(1, priors[0] + 2, "both sides");
    second_side = release_cycle[1];
    wait_done(2, priors[1] + 1, "both sides");
    check_side(1, SIDE_BID, starts[0], "both sides");
    check_side(1, SIDE_ASK, starts[1], "both sides");
    check_side(2, SIDE_BID, starts[2], "both sides");
    if (release_cycle[2] > second_side) begin
      $error("both sides: book 2 waited behind the second side of book 1");
      errors++;
    end
  endtask

  // A trigger for a side whose engine has claimed it but not yet read it adds no run
  task automatic run_covered();
    int offsets[$];
    int start;
    int prior;
    $display("a trigger while its side waits to be read");
    offsets = {};
    add_bucket(offsets, 60, 1);
    add_bucket(offsets, 63, 2);
    place_side(3, SIDE_BID, 60, offsets);
    start = expected_start(3, SIDE_BID);
    prior = done_count[3];
    trigger(3, SIDE_BID, 1'b0);
    while (!dut.unread[0] && !dut.unread[1]) begin
      @(posedge clk);
    end
    trigger(3, SIDE_BID, 1'b0);
    wait_done(3, prior + 1, "covered trigger");
    repeat (300) @(posedge clk);
    check_side(3, SIDE_BID, start, "covered trigger");
    if (done_count[3] != prior + 1) begin
      $error("covered trigger: book 3 ran %0d times", done_count[3] - prior);
      errors++;
    end
  endtask

  // Eviction into a full far store drops levels and marks the book
  task automatic run_far_full();
    int offsets[$];
    int stale_before;
    $display("eviction with no free far slot");
    offsets = {};
    add_bucket(offsets, 70, 1);
    add_bucket(offsets, 73, 3);
    place_side(10, SIDE_BID, 70, offsets);
    far_capacity = far_store.num() + 10;
    stale_before = stale_count[10];
    recenter(10, SIDE_BID, 1'b0, SLIDE_LIMIT, "far full");
    if (stale_count[10] == stale_before) begin
      $error("far full: no stale mark for book 10");
      errors++;
    end else begin
      $display("  far full: book 10 marked stale %0d times", stale_count[10] - stale_before);
    end
    far_capacity = 1 << 30;
  endtask

  // Pull requests and main far writes on input slots
  task automatic inject(input int book, input logic side, input int offset, input logic far_write,
                        input gob_level_t level);
    input_t entry;
    entry.book      = BOOK_W'(book);
    entry.side      = side;
    entry.offset    = OFFSET_W'(offset);
    entry.far_write = far_write;
    entry.level     = level;
    entry.seq       = SEQ_W'(cycle);
    entry.clear     = 1'b0;
    entry.live      = 1'b0;
    entry.queue     = '0;
    injected.push_back(entry);
    inject_count = injected.size();
    inject_head  = injected[0];
  endtask

  task automatic inject_clear(input int book, input int queue);
    input_t entry;
    entry.book      = BOOK_W'(book);
    entry.side      = SIDE_BID;
    entry.offset    = '0;
    entry.far_write = 1'b0;
    entry.level     = '0;
    entry.seq       = SEQ_W'(cycle);
    entry.clear     = 1'b1;
    entry.live      = 1'b0;
    entry.queue     = PARK_Q_W'(queue);
    injected.push_back(entry);
    inject_count = injected.size();
    inject_head  = injected[0];
  endtask

  // Snapshot stand-in: a CLEAR waits while the pull engine holds its park queue, from the first
  // cycle in which the queue can be quiet, two cycles after the CLEAR is in S13. Its rebuild then
  // takes the book's new epoch.
  task automatic clear_rebuild(input int book, input int queue, input string name,
                               output int held_cycles);
    longint start;
    inject_clear(book, queue);
    start = cycle;
    do begin
      @(negedge clk);
    end while (!(pipe.s[13].valid && pipe.s[13].kind == SLOT_EVENT &&
                 pipe.s[13].evt.etype == EV_CLEAR && pipe.s[13].book == book));
    repeat (2) @(negedge clk);
    held_cycles = 0;
    while (bookst.clear_hold[queue]) begin
      @(negedge clk);
      held_cycles++;
      if (cycle - start > RUN_TIMEOUT) begin
        $error("%s: the CLEAR of book %0d still held after %0d cycles", name, book, RUN_TIMEOUT);
        errors++;
        break;
      end
    end
    epochs[book] = epochs[book] + 1'b1;
  endtask

  task automatic pull(input int book, input logic side, input int from, input logic held);
    pull_from_of[side][book] = from;
    inject(book, side, from, 1'b0, '0);
    repeat (12) @(negedge clk);
    rc.pull_req  = 1'b1;
    rc.pull_book = BOOK_W'(book);
    rc.pull_side = side;
    rc.pull_from = OFFSET_W'(from);
    rc.pull_wait = held;
    @(negedge clk);
    rc.pull_req  = 1'b0;
    rc.pull_wait = 1'b0;
  endtask

  // Held pull raised by its own event at S12, as the side stage raises it
  task automatic held_pull(input int book, input logic side, input int from);
    logic [SEQ_W-1:0] seq;
    pull_from_of[side][book] = from;
    seq = SEQ_W'(cycle);
    inject(book, side, from, 1'b0, '0);
    do begin
      @(negedge clk);
    end while (!(pipe.s[12].valid && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].book == book &&
                 pipe.s[12].evt.seq == seq));
    rc.pull_req  = 1'b1;
    rc.pull_book = BOOK_W'(book);
    rc.pull_side = side;
    rc.pull_from = OFFSET_W'(from);
    rc.pull_wait = 1'b1;
    @(negedge clk);
    rc.pull_req  = 1'b0;
    rc.pull_wait = 1'b0;
  endtask

  task automatic wait_merge(input int count, input string name);
    longint start;
    start = cycle;
    while (merges < count) begin
      @(posedge clk);
      if (cycle - start > RUN_TIMEOUT) begin
        $error("%s: no merge after %0d cycles", name, RUN_TIMEOUT);
        errors++;
        return;
      end
    end
    @(posedge clk);
  endtask

  task automatic run_pulls();
    int         offsets       [$];
    int         prior;
    int         errors_before;
    int         held;
    int         base;
    gob_level_t level;
    $display("far pulls");
    base = 46 * BUCKET_TICKS;

    // Far levels past a window tail, the window's own levels above them
    offsets = {};
    add_bucket(offsets, 50, 9);
    add_bucket(offsets, 45, 13);
    add_bucket(offsets, 41, 11);
    add_bucket(offsets, 30, 5);
    place_side(5, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    pull(5, SIDE_BID, 50 * BUCKET_TICKS, 1'b0);
    wait_merge(prior + 1, "pull past a window tail");
    if (merge_errors == errors_before) begin
      $display("  pull past a window tail: %0d levels merged", count_valid(merged));
    end

    // A level found by the pull and then raised by an ADD of 50 from 100 to 150, in the far store
    // only
    offsets = {base + 10, base + 6, base + 2, base - 40};
    place_side(6, SIDE_BID, 50, offsets);
    truth[key_of(6, SIDE_BID, base+6)] = {QTY_W'(100), CNT_W'(1)};
    far_put(6, SIDE_BID, base + 6, {QTY_W'(100), CNT_W'(1)});
    prior = merges;
    pull(6, SIDE_BID, base + 12, 1'b0);
    while (dut.u_pull.used < 2) begin
      @(negedge clk);
    end
    inject(6, SIDE_BID, base + 6, 1'b1, {QTY_W'(150), CNT_W'(2)});
    wait_merge(prior + 1, "pull raised after its lookup");
    if (merged[1].offset != OFFSET_W'(base + 6) || merged[1].value.qty != 150) begin
      $error("pull raised after its lookup: level %0d merged with qty %0d, expected 150",
             merged[1].offset, merged[1].value.qty);
      errors++;
    end else begin
      $display("  pull raised after its lookup: level %0d merged with qty 150", base + 6);
    end

    // Levels patched by main writes while the pull scans
    offsets = {base + 10, base + 6, base + 2, base - 40, base - 41};
    place_side(6, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    pull(6, SIDE_BID, base + 12, 1'b1);
    level     = truth[key_of(6, SIDE_BID, base+10)];
    level.qty = level.qty + 50;
    inject(6, SIDE_BID, base + 10, 1'b1, level);
    repeat (3) @(negedge clk);
    inject(6, SIDE_BID, base + 8, 1'b1, random_level());
    repeat (5) @(negedge clk);
    inject(6, SIDE_BID, base + 6, 1'b1, '0);
    repeat (20) @(negedge clk);
    inject(6, SIDE_BID, base - 20, 1'b1, random_level());
    level     = truth[key_of(6, SIDE_BID, base+10)];
    level.qty = level.qty + 50;
    inject(6, SIDE_BID, base + 10, 1'b1, level);
    wait_merge(prior + 1, "pull patched");
    if (merge_errors == errors_before) begin
      $display("  pull patched by main writes: %0d levels merged, level %0d has qty %0d",
               count_valid(merged), base + 10, merged[0].value.qty);
    end
    if (!merged_held) begin
      $error("pull patched: the held view was not marked");
      errors++;
    end

    // A view held by a late pull while more events of the side pass
    offsets = {base - 30, base - 90, base - 150};
    place_side(6, SIDE_BID, 50, offsets);
    prior = merges;
    pull(6, SIDE_BID, base, 1'b0);
    for (int k = 0; k < 8; k++) begin
      inject(6, SIDE_BID, 50 * BUCKET_TICKS + k, 1'b0, '0);
      if (k == 3) begin
        repeat (11) @(negedge clk);
        rc.pull_wait = 1'b1;
        @(negedge clk);
        rc.pull_wait = 1'b0;
      end
    end
    wait_merge(prior + 1, "held pull");
    if (!merged_held) begin
      $error("held pull: the held view was not marked");
      errors++;
    end else begin
      $display("  held pull: merged with the header of sequence %0d", merged_seq);
    end

    // Held views of more sides than the pull queue holds, back to back. Every one must be
    // published by a held merge, so those that find the queue full wait for room.
    begin
      int held_books[$];
      held_books = {1, 2, 3, 4, 10, 13, 14};
      held_merges.delete();
      prior = merges;
      foreach (held_books[k]) begin
        place_side(held_books[k], SIDE_BID, 50, {base - 30, base - 90, base - 150, base - 400});
      end
      foreach (held_books[k]) begin
        held_pull(held_books[k], SIDE_BID, base);
      end
      wait_merge(prior + held_books.size(), "held pulls past a full queue");
      foreach (held_books[k]) begin
        if (!held_merges.exists({SIDE_BID, BOOK_W'(held_books[k])})) begin
          $error("held pulls past a full queue: book %0d bid never merged its held view",
                 held_books[k]);
          errors++;
        end
      end
      $display("  held pulls past a full queue: %0d held merges for %0d sides, queue of %0d",
               held_merges.num(), held_books.size(), PULL_QUEUE);
    end

    // Pulls of empty caches, which start at the best end of the range
    offsets = {0, 1, 70, 300};
    place_side(5, SIDE_ASK, 120, offsets);
    prior = merges;
    errors_before = merge_errors;
    pull(5, SIDE_ASK, 0, 1'b0);
    wait_merge(prior + 1, "empty ask cache pull");
    offsets = {RANGE_TICKS - 1, RANGE_TICKS - 3, RANGE_TICKS - 200};
    place_side(5, SIDE_BID, 100, offsets);
    pull(5, SIDE_BID, RANGE_TICKS - 1, 1'b0);
    wait_merge(prior + 2, "empty bid cache pull");
    if (merge_errors == errors_before) begin
      $display("  empty cache pulls: %0d bid levels merged, the best end included", count_valid(
               merged));
    end

    // A pull that runs to the end of the range
    offsets = {70, 30, 5, 0};
    place_side(5, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    pull(5, SIDE_BID, 100, 1'b0);
    wait_merge(prior + 1, "pull to the range end");
    if (merge_errors == errors_before) begin
      $display("  pull to the range end: %0d levels merged", count_valid(merged));
    end

    // A pull slowed by two jumps, which go first on the far store, while main writes change
    // and remove levels it has already found
    place_heavy_jumps(11, 12);
    offsets = {base + 10, base + 6, base + 2, base - 40, base - 41, base - 50};
    place_side(6, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    fork
      two_jumps(11, SIDE_ASK, 12, SIDE_BID, "jumps beside a pull");
      begin
        repeat (20) @(negedge clk);
        pull(6, SIDE_BID, base + 12, 1'b0);
        repeat (60) @(negedge clk);
        inject(6, SIDE_BID, base + 6, 1'b1, '0);
        level     = truth[key_of(6, SIDE_BID, base+10)];
        level.qty = level.qty + 50;
        inject(6, SIDE_BID, base + 10, 1'b1, level);
        inject(6, SIDE_BID, base + 4, 1'b1, random_level());
        repeat (30) @(negedge clk);
        inject(6, SIDE_BID, base + 2, 1'b1, '0);
        wait_merge(prior + 1, "pull beside jumps");
      end
    join
    if (merge_errors == errors_before) begin
      $display("  pull beside jumps: %0d levels merged", count_valid(merged));
    end

    // A pull queued for a book goes after the book's recenter
    offsets = {};
    add_bucket(offsets, 50, 1);
    add_bucket(offsets, 53, 4);
    add_bucket(offsets, 44, 3);
    add_bucket(offsets, 40, 5);
    place_side(8, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    pull(8, SIDE_BID, 50 * BUCKET_TICKS, 1'b0);
    recenter(8, SIDE_BID, 1'b0, SLIDE_LIMIT, "slide during a pull");
    wait_merge(prior + 1, "pull behind a recenter");
    if (merge_errors == errors_before) begin
      $display("  pull behind a recenter: %0d levels merged", count_valid(merged));
    end

    // A pull whose book gets a new epoch is dropped
    offsets = {};
    add_bucket(offsets, 40, 2);
    add_bucket(offsets, 30, 2);
    place_side(9, SIDE_BID, 50, offsets);
    prior = merges;
    pull(9, SIDE_BID, 50 * BUCKET_TICKS, 1'b0);
    repeat (20) @(negedge clk);
    epochs[9] = epochs[9] + 1'b1;
    repeat (400) @(negedge clk);
    if (merges != prior || dut.u_pull.state != 0) begin
      $error("pull with a new epoch: %0d merges, engine not idle", merges - prior);
      errors++;
    end else begin
      $display("  pull with a new epoch: dropped without a merge");
    end

    // A pull that holds no view is dropped when its book is cleared while it scans, and the
    // CLEAR waits for nothing
    offsets = {};
    add_bucket(offsets, 40, 2);
    add_bucket(offsets, 30, 2);
    place_side(9, SIDE_BID, 50, offsets);
    prior = merges;
    pull(9, SIDE_BID, 50 * BUCKET_TICKS, 1'b0);
    clear_rebuild(9, 1, "plain pull of a cleared book", held);
    repeat (400) @(negedge clk);
    if (merges != prior || dut.u_pull.state != 0 || held != 0) begin
      $error("plain pull of a cleared book: %0d merges, engine state %0d, CLEAR held %0d cycles",
             merges - prior, dut.u_pull.state, held);
      errors++;
    end else begin
      $display("  plain pull of a cleared book: dropped without a merge, CLEAR not held");
    end

    // A held pull whose book is cleared while it scans keeps its view, which belongs to an event
    // before the CLEAR. It merges the levels from before the CLEAR with that event's header, and
    // the CLEAR waits for the merge.
    offsets = {};
    add_bucket(offsets, 40, 2);
    add_bucket(offsets, 30, 2);
    place_side(9, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    held_merges.delete();
    held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
    clear_rebuild(9, 2, "held pull of a cleared book", held);
    if (merges != prior + 1 || !held_merges.exists({SIDE_BID, BOOK_W'(9)}) || held == 0) begin
      $error("held pull of a cleared book: %0d merges, held merge %0d, CLEAR held %0d cycles",
             merges - prior, held_merges.exists({SIDE_BID, BOOK_W'(9)}), held);
      errors++;
    end else if (merge_errors == errors_before) begin
      $display("  held pull of a cleared book: %0d levels merged, CLEAR held %0d cycles",
               count_valid(merged), held);
    end
    repeat (50) @(negedge clk);
    if (merges != prior + 1 || dut.u_pull.state != 0 || dut.u_pull.u_queue.count != 0) begin
      $error("held pull of a cleared book: %0d merges, engine not idle", merges - prior);
      errors++;
    end

    // Random writes across many pulls
    for (int round = 0; round < 40; round++) begin
      int from;
      offsets = {};
      for (int k = 0; k < 12; k++) begin
        offsets.push_back($urandom_range(base + 60, base - 200));
      end
      offsets.sort();
      place_side(7, SIDE_ASK, 20, offsets);
      from  = offsets[0] - 1;
      prior = merges;
      pull(7, SIDE_ASK, from, 1'b0);
      for (int k = 0; k < 6; k++) begin
        repeat ($urandom_range(12)) @(negedge clk);
        inject(7, SIDE_ASK, $urandom_range(base + 60, from + 1), 1'b1, ($urandom_range(3
               ) == 0) ? gob_level_t'('0) : random_level());
      end
      wait_merge(prior + 1, "pull soak");
    end

    // Sparse sides, where searches skip empty buckets while new levels appear in them
    for (int round = 0; round < 60; round++) begin
      int from;
      offsets = {};
      for (int k = 0; k < 3; k++) begin
        offsets.push_back($urandom_range(base + 900, base + 100));
      end
      place_side(7, SIDE_ASK, 20, offsets);
      from  = base + 99;
      prior = merges;
      pull(7, SIDE_ASK, from, 1'b0);
      for (int k = 0; k < 10; k++) begin
        repeat ($urandom_range(40)) @(negedge clk);
        inject(7, SIDE_ASK, $urandom_range(base + 900, from + 1), 1'b1, random_level());
      end
      wait_merge(prior + 1, "sparse pull soak");
    end
    $display("  pull soak: %0d merges checked, %0d short after a removal, %0d errors", merges,
             short_merges, merge_errors);
  endtask

  // Pull request of a slot at S12 that holds nothing
  task automatic raise_pull(input int book, input logic side, input int from);
    rc.pull_req  = 1'b1;
    rc.pull_book = BOOK_W'(book);
    rc.pull_side = side;
    rc.pull_from = OFFSET_W'(from);
    rc.pull_wait = 1'b0;
    @(negedge clk);
    rc.pull_req = 1'b0;
  endtask

  // Wait until the pull engine's merge slot has been granted
  task automatic wait_granted(input string name);
    longint start;
    start = cycle;
    while (int'(dut.u_pull.state) != 6) begin
      @(negedge clk);
      if (cycle - start > RUN_TIMEOUT) begin
        $error("%s: no merge slot granted after %0d cycles", name, RUN_TIMEOUT);
        errors++;
        return;
      end
    end
  endtask

  // Ask side of book 4 with far levels close past a base and more beyond
  task automatic place_late_side(input int base);
    int offsets[$];
    offsets = {base + 3, base + 9, base + 10};
    for (int k = 0; k < 10; k++) begin
      offsets.push_back(base + 23 + 7 * k);
    end
    place_side(4, SIDE_ASK, 20, offsets);
  endtask

  task automatic run_late_pulls();
    int base;
    int prior;
    int errors_before;
    int renewed;
    int rescanned;
    int expected;
    $display("pull requests that meet a scan or a granted merge");
    base = 46 * BUCKET_TICKS;

    // Closer tail after the grant: the merge keeps its offset and the side scans again
    place_late_side(base);
    prior         = merges;
    errors_before = merge_errors;
    pull(4, SIDE_ASK, base + 10, 1'b0);
    wait_granted("closer tail after the grant");
    raise_pull(4, SIDE_ASK, base);
    wait_merge(prior + 1, "closer tail after the grant");
    pull_from_of[SIDE_ASK][4] = base;
    wait_merge(prior + 2, "closer tail after the grant, second merge");
    if (merge_errors == errors_before && merges == prior + 2) begin
      $display("  closer tail after the grant: merged from %0d, then from %0d with %0d levels",
               base + 10, merged_from, count_valid(merged));
    end

    // Farther tail after the grant: one merge, from the offset its list follows
    place_late_side(base);
    prior         = merges;
    errors_before = merge_errors;
    pull(4, SIDE_ASK, base, 1'b0);
    wait_granted("farther tail after the grant");
    raise_pull(4, SIDE_ASK, base + 10);
    wait_merge(prior + 1, "farther tail after the grant");
    repeat (300) @(negedge clk);
    if (merges != prior + 1 || dut.u_pull.state != 0) begin
      $error("farther tail after the grant: %0d merges, engine not idle", merges - prior);
      errors++;
    end else if (merge_errors == errors_before) begin
      $display("  farther tail after the grant: one merge from %0d", merged_from);
    end

    // Closer tail at every point of a pull. The first merge may follow either offset, and one
    // that follows the old offset must be followed by a merge from the new one.
    renewed   = 0;
    rescanned = 0;
    for (int delay = 0; delay < 400; delay++) begin
      place_late_side(base);
      prior = merges;
      pull(4, SIDE_ASK, base + 10, 1'b0);
      repeat (delay) @(negedge clk);
      if (merges != prior) begin
        wait_merge(prior + 1, "closer tail sweep");
        break;
      end
      pull_from_of[SIDE_ASK][4]  = base;
      pull_from_alt[SIDE_ASK][4] = base + 10;
      raise_pull(4, SIDE_ASK, base);
      wait_merge(prior + 1, "closer tail sweep");
      expected = 1;
      if (merged_from == OFFSET_W'(base + 10)) begin
        pull_from_alt[SIDE_ASK][4] = -1;
        wait_merge(prior + 2, "closer tail sweep, second merge");
        expected = 2;
        renewed++;
      end else begin
        rescanned++;
      end
      pull_from_alt[SIDE_ASK][4] = -1;
      repeat (30) @(negedge clk);
      if (merges != prior + expected || dut.u_pull.state != 0 || dut.u_pull.u_queue.count != 0) begin
        $error("closer tail sweep at %0d cycles: %0d merges, last from %0d, engine not idle",
               delay, merges - prior, merged_from);
        errors++;
      end
    end
    if (renewed == 0 || rescanned == 0) begin
      $error("closer tail sweep: %0d renewed after the grant, %0d scanned again before it",
             renewed, rescanned);
      errors++;
    end else begin
      $display("  closer tail sweep: %0d renewed after the merge request, %0d scanned again",
               renewed, rescanned);
    end
  endtask

  // Change of book state at S12 that holds both sides of a book
  task automatic held_pair(input int book, input logic side, input int from, input int other_from);
    input_t             entry;
    logic   [SEQ_W-1:0] seq;
    pull_from_of[side][book]  = from;
    pull_from_of[!side][book] = other_from;
    seq                       = SEQ_W'(cycle);
    entry                     = '{default: '0};
    entry.book                = BOOK_W'(book);
    entry.side                = side;
    entry.seq                 = seq;
    entry.live                = 1'b1;
    injected.push_back(entry);
    inject_count = injected.size();
    inject_head  = injected[0];
    do begin
      @(negedge clk);
    end while (!(pipe.s[12].valid && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].book == book &&
                 pipe.s[12].evt.seq == seq));
    rc.pull_req         = 1'b1;
    rc.pull_book        = BOOK_W'(book);
    rc.pull_side        = side;
    rc.pull_from        = OFFSET_W'(from);
    rc.pull_wait        = 1'b1;
    rc.pull_second_req  = 1'b1;
    rc.pull_second_from = OFFSET_W'(other_from);
    @(negedge clk);
    rc.pull_req        = 1'b0;
    rc.pull_wait       = 1'b0;
    rc.pull_second_req = 1'b0;
  endtask

  // Both sides of a book with far levels past a base
  task automatic place_pair(input int book, input int base);
    place_side(book, SIDE_BID, 50, {base - 30, base - 90, base - 150, base - 400});
    place_side(book, SIDE_ASK, 20, {base + 30, base + 90, base + 150, base + 400});
  endtask

  // Count where second requests went
  int second_queued;
  int second_backlog;
  int pair_backlog;

  // Requests reach the queue a cycle after S12
  always @(posedge clk) begin
    if (rst_n && dut.u_pull.u_queue.second_valid) begin
      if (dut.u_pull.u_queue.push_second) begin
        second_queued++;
      end
      if (dut.u_pull.u_queue.backlog_second && dut.u_pull.u_queue.backlog_first) begin
        pair_backlog++;
      end else if (dut.u_pull.u_queue.backlog_second) begin
        second_backlog++;
      end
    end
  end

  task automatic run_pair_pulls();
    int base;
    int prior;
    int errors_before;
    int books[$];
    int cleared_book;
    int hold_before;
    int backlog_before;
    $display("second pull requests for the other side of a book");
    base           = 46 * BUCKET_TICKS;
    second_queued  = 0;
    second_backlog = 0;
    pair_backlog   = 0;

    // Both held sides into an empty queue in one cycle
    place_pair(2, base);
    held_merges.delete();
    prior         = merges;
    errors_before = merge_errors;
    held_pair(2, SIDE_BID, base, base);
    wait_merge(prior + 2, "both sides held");
    if (!held_merges.exists(
            {SIDE_BID, BOOK_W'(2)}
        ) || !held_merges.exists(
            {SIDE_ASK, BOOK_W'(2)}
        )) begin
      $error("both sides held: %0d held merges, expected one per side", held_merges.num());
      errors++;
    end else if (merge_errors == errors_before) begin
      $display("  both sides held: each side merged its held view");
    end

    // More held sides than the queue holds: the pairs split between queue and backlog, or wait
    // in the backlog together, and a pair that waits when its book is cleared still merges both
    // views while the CLEAR waits
    books        = {3, 4, 10, 13, 14};
    cleared_book = 13;
    held_merges.delete();
    side_merges.delete();
    place_side(1, SIDE_BID, 50, {base - 30, base - 90, base - 150, base - 400});
    foreach (books[k]) begin
      place_pair(books[k], base);
    end
    prior         = merges;
    errors_before = merge_errors;
    held_pull(1, SIDE_BID, base);
    hold_before = hold_cycles[3];
    backlog_before = backlog_holds[3];
    foreach (books[k]) begin
      held_pair(books[k], (k % 2 == 0) ? SIDE_BID : SIDE_ASK, base, base);
      if (books[k] == cleared_book) begin
        inject_clear(cleared_book, 3);
      end
    end
    wait_merge(prior + 1 + 2 * books.size(), "held pairs past a full queue");
    repeat (600) @(negedge clk);
    if (bookst.clear_hold[3] || hold_cycles[3] == hold_before ||
        backlog_holds[3] == backlog_before) begin
      $error(
          "held pairs past a full queue: CLEAR hold %0d now, %0d cycles in all, %0d by the backlog",
          bookst.clear_hold[3], hold_cycles[3] - hold_before, backlog_holds[3] - backlog_before);
      errors++;
    end
    epochs[cleared_book] = epochs[cleared_book] + 1'b1;
    if (!held_merges.exists({SIDE_BID, BOOK_W'(1)})) begin
      $error("held pairs past a full queue: book 1 bid never merged its held view");
      errors++;
    end
    foreach (books[k]) begin
      for (int side = 0; side < 2; side++) begin
        if (!held_merges.exists(
                {1'(side), BOOK_W'(books[k])}
            ) || side_merges[{1'(side), BOOK_W'(books[k])}] != 1) begin
          $error("held pairs past a full queue: book %0d side %0d merged %0d times, held %0d",
                 books[k], side, side_merges.exists({1'(side), BOOK_W'(books[k])}
                 ) ? side_merges[{1'(side), BOOK_W'(books[k])}] : 0, held_merges.exists(
                 {1'(side), BOOK_W'(books[k])}));
          errors++;
        end
      end
    end
    if (second_queued == 0 || second_backlog == 0 || pair_backlog == 0) begin
      $error("held pairs: second requests %0d queued, %0d backlogged alone, %0d with their first",
             second_queued, second_backlog, pair_backlog);
      errors++;
    end else begin
      $display(
          "  held pairs: %0d held merges, second requests %0d queued, %0d backlogged alone, %0d with their first",
          held_merges.num(), second_queued, second_backlog, pair_backlog);
    end
    if (dut.u_pull.state != 0 || dut.u_pull.u_queue.count != 0 || !dut.u_pull.u_queue.backlog_empty) begin
      $error("held pairs: pull engine not idle at the end");
      errors++;
    end
  endtask

  function automatic int count_valid(input gob_pulled_t [PULL_LEVELS-1:0] levels);
    int count;
    count = 0;
    for (int k = 0; k < PULL_LEVELS; k++) begin
      if (levels[k].valid) count++;
    end
    return count;
  endfunction

  // Change of book state at S12 on one side of a book that holds the other side too
  task automatic held_change(input int book, input logic side, input int from,
                             input int other_from);
    logic [SEQ_W-1:0] seq;
    pull_from_of[side][book]  = from;
    pull_from_of[!side][book] = other_from;
    seq                       = SEQ_W'(cycle);
    inject(book, side, from, 1'b0, '0);
    do begin
      @(negedge clk);
    end while (!(pipe.s[12].valid && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].book == book &&
                 pipe.s[12].evt.seq == seq));
    rc.pull_req         = 1'b1;
    rc.pull_book        = BOOK_W'(book);
    rc.pull_side        = side;
    rc.pull_from        = OFFSET_W'(from);
    rc.pull_wait        = 1'b1;
    rc.pull_second_req  = 1'b1;
    rc.pull_second_from = OFFSET_W'(other_from);
    @(negedge clk);
    rc.pull_req        = 1'b0;
    rc.pull_wait       = 1'b0;
    rc.pull_second_req = 1'b0;
  endtask

  // Slow pull: one far level in each of eight far buckets below a base, so the scan looks up
  // every offset of eight far buckets
  task automatic place_slow_side(input int book, input int base);
    int offsets[$];
    offsets = {};
    for (int k = 0; k < 8; k++) begin
      offsets.push_back(base - 30 - k * FAR_BUCKET_TICKS);
    end
    place_side(book, SIDE_BID, 50, offsets);
  endtask

  // Pulls of a recentered book, queued, in the backlog and held, neither delay its release nor
  // are lost, and a held side that is held again by a change of book state carries that event
  task automatic run_claimed_pulls();
    int offsets[$];
    int base;
    int prior;
    int merges_before[int];
    int slow_books[$];
    $display("pulls of books under recentering");
    base = 46 * BUCKET_TICKS;
    held_merges.delete();
    side_merges.delete();

    // A slide of book 8 with its pulls queued behind slow pulls and waiting in the backlog
    slow_books = {1, 2, 3};
    foreach (slow_books[k]) begin
      place_slow_side(slow_books[k], base);
    end
    offsets = {};
    add_bucket(offsets, 50, 1);
    add_bucket(offsets, 53, 4);
    add_bucket(offsets, 44, 3);
    add_bucket(offsets, 40, 5);
    place_side(8, SIDE_BID, 50, offsets);
    place_side(8, SIDE_ASK, 20, {base + 30, base + 90, base + 150, base + 400});
    prior = merges;
    held_pull(1, SIDE_BID, base);
    held_pull(8, SIDE_BID, 50 * BUCKET_TICKS);
    held_pull(2, SIDE_BID, base);
    held_pull(3, SIDE_BID, base);
    held_pull(8, SIDE_ASK, base);

    // Give the request the cycle it takes to reach the queue
    @(negedge clk);
    if (dut.u_pull.u_queue.backlog_empty) begin
      $error("pulls under recentering: the held ask pull of book 8 is not in the backlog");
      errors++;
    end
    recenter(8, SIDE_BID, 1'b0, SLIDE_LIMIT, "slide with pulls of its book waiting");
    if (side_merges.exists(
            {SIDE_BID, BOOK_W'(8)}
        ) || side_merges.exists(
            {SIDE_ASK, BOOK_W'(8)}
        )) begin
      $error("slide with pulls of its book waiting: a pull of book 8 merged before the release");
      errors++;
    end
    wait_merge(prior + 5, "pulls behind a slide");
    foreach (slow_books[k]) begin
      if (!held_merges.exists({SIDE_BID, BOOK_W'(slow_books[k])})) begin
        $error("pulls behind a slide: book %0d bid never merged its held view", slow_books[k]);
        errors++;
      end
    end
    if (!held_merges.exists(
            {SIDE_BID, BOOK_W'(8)}
        ) || !held_merges.exists(
            {SIDE_ASK, BOOK_W'(8)}
        )) begin
      $error("pulls behind a slide: a held view of book 8 was never merged");
      errors++;
    end else begin
      $display("  pulls behind a slide: both held views of book 8 merged after its release");
    end

    // Two jumps at once, each book with a held pull behind slow pulls
    place_heavy_jumps(11, 12);
    foreach (slow_books[k]) begin
      place_slow_side(slow_books[k], base);
    end
    held_merges.delete();
    prior = merges;
    held_pull(1, SIDE_BID, base);
    held_pull(2, SIDE_BID, base);
    held_pull(11, SIDE_ASK, 0);
    held_pull(3, SIDE_BID, base);
    held_pull(12, SIDE_BID, 40 * BUCKET_TICKS);
    two_jumps(11, SIDE_ASK, 12, SIDE_BID, "two jumps with pulls of their books waiting");
    wait_merge(prior + 5, "pulls behind two jumps");
    if (!held_merges.exists(
            {SIDE_ASK, BOOK_W'(11)}
        ) || !held_merges.exists(
            {SIDE_BID, BOOK_W'(12)}
        )) begin
      $error("pulls behind two jumps: a held view of a jumped book was never merged");
      errors++;
    end

    // A held side in the backlog held again by a change of book state on the other side
    foreach (slow_books[k]) begin
      place_slow_side(slow_books[k], base);
    end
    place_slow_side(4, base);
    place_pair(10, base);
    held_merges.delete();
    prior = merges;
    held_pull(1, SIDE_BID, base);
    held_pull(2, SIDE_BID, base);
    held_pull(3, SIDE_BID, base);
    held_pull(4, SIDE_BID, base);
    held_pull(10, SIDE_BID, base);
    repeat (20) @(negedge clk);
    held_change(10, SIDE_ASK, base, base);
    wait_merge(prior + 6, "backlog side held by a change of state");
    if (!held_merges.exists(
            {SIDE_BID, BOOK_W'(10)}
        ) || !held_merges.exists(
            {SIDE_ASK, BOOK_W'(10)}
        )) begin
      $error("backlog side held by a change of state: book 10 did not merge both held views");
      errors++;
    end else begin
      $display("  backlog side held by a change of state: both sides of book 10 merged");
    end
    if (dut.u_pull.state != 0 || dut.u_pull.u_queue.count != 0 || !dut.u_pull.u_queue.backlog_empty) begin
      $error("pulls under recentering: pull engine not idle at the end");
      errors++;
    end
  endtask

  // Scans stopped by a claim while their list held levels
  int aside_filled;

  always @(posedge clk) begin
    if (rst_n && (int'(dut.u_pull.state) == 2 || int'(dut.u_pull.state) == 3) &&
        dut.u_pull.u_queue.head_claimed && dut.u_pull.used != 0) begin
      aside_filled++;
    end
  end

  // Wait until the pull engine's list holds a number of levels
  task automatic wait_listed(input int levels, input string name);
    longint start;
    start = cycle;
    while (!(dut.u_pull.used >= levels &&
             (int'(dut.u_pull.state) == 2 || int'(dut.u_pull.state) == 3))) begin
      @(negedge clk);
      if (cycle - start > RUN_TIMEOUT) begin
        $error("%s: the pull listed no %0d levels after %0d cycles", name, levels, RUN_TIMEOUT);
        errors++;
        return;
      end
    end
  endtask

  // Pulls pending when their book is recentered are dropped with their lists, held pulls of a
  // cleared book merge before its CLEAR goes on, and no merge brings back a level from before the
  // move or the rebuild
  task automatic run_dropped_pulls();
    int offsets       [$];
    int held;
    int listed;
    int pulled;
    int prior;
    int errors_before;
    int aside_before;
    int slow_books    [$];
    int base;
    $display("pulls pending when their book is parked");
    base = 46 * BUCKET_TICKS;

    // A slide claimed while the pull of its side holds the far levels that the slide brings in.
    // A replayed DELETE then empties the first of them with a window write, which the list would
    // never see.
    offsets = {};
    add_bucket(offsets, 50, 8);
    add_bucket(offsets, 49, 4);
    add_bucket(offsets, 45, 16);
    place_side(9, SIDE_BID, 50, offsets);
    pulled        = 50 * BUCKET_TICKS - 4;
    prior         = merges;
    errors_before = merge_errors;
    aside_before  = aside_filled;
    pull(9, SIDE_BID, 50 * BUCKET_TICKS, 1'b0);
    wait_listed(2, "slide over a listed pull");
    recenter(9, SIDE_BID, 1'b0, SLIDE_LIMIT, "slide over a listed pull");
    if (merges != prior) begin
      $error("slide over a listed pull: %0d merges before the release", merges - prior);
      errors++;
    end
    truth.delete(key_of(9, SIDE_BID, pulled));
    row_put(9, SIDE_BID, pulled, '0);
    inject(9, SIDE_BID, pulled, 1'b0, '0);
    wait_merge(prior + 1, "slide over a listed pull");
    for (int k = 0; k < PULL_LEVELS; k++) begin
      if (merged[k].valid && int'(merged[k].offset) >= 49 * BUCKET_TICKS) begin
        $error("slide over a listed pull: the merge brings back level %0d from before the slide",
               merged[k].offset);
        errors++;
      end
    end
    if (aside_filled == aside_before) begin
      $error("slide over a listed pull: the claim did not meet a list with levels");
      errors++;
    end else if (merge_errors == errors_before) begin
      $display(
          "  slide over a listed pull: list dropped at the claim, %0d levels merged after the release",
          count_valid(merged));
    end

    // A CLEAR while the held pull of its book holds levels. The held view merges those levels,
    // which stand until the CLEAR is applied, and the CLEAR waits for it. The rebuild's own pull
    // then merges only levels placed after the CLEAR.
    offsets = {};
    add_bucket(offsets, 50, 8);
    add_bucket(offsets, 45, 4);
    place_side(9, SIDE_BID, 50, offsets);
    prior = merges;
    errors_before = merge_errors;
    held_merges.delete();
    held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
    wait_listed(2, "CLEAR over a listed pull");
    clear_rebuild(9, 0, "CLEAR over a listed pull", held);
    listed = count_valid(merged);
    if (merges != prior + 1 || !held_merges.exists(
            {SIDE_BID, BOOK_W'(9)}
        ) || listed == 0 || dut.u_pull.u_queue.count != 0 || held == 0) begin
      $error(
          "CLEAR over a listed pull: %0d merges of %0d levels, %0d requests left, held %0d cycles",
          merges - prior, count_valid(merged), dut.u_pull.u_queue.count, held);
      errors++;
    end else if (merge_errors == errors_before) begin
      $display("  CLEAR over a listed pull: held view merged %0d levels, CLEAR held %0d cycles",
               count_valid(merged), held);
    end
    prior   = merges;
    offsets = {};
    add_bucket(offsets, 50, 16);
    add_bucket(offsets, 44, 8);
    place_side(9, SIDE_BID, 50, offsets);
    held_merges.delete();
    errors_before = merge_errors;
    held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
    wait_merge(prior + 1, "pull after a CLEAR");
    if (!held_merges.exists({SIDE_BID, BOOK_W'(9)})) begin
      $error("pull after a CLEAR: the held view of book 9 was not merged");
      errors++;
    end else if (merge_errors == errors_before) begin
      $display("  pull after a CLEAR: %0d levels of the rebuild merged", count_valid(merged));
    end

    // A CLEAR of a book whose held pull waits behind slow pulls of other books. The CLEAR waits
    // until the held view has merged, and the rebuild's own held pull merges after it.
    slow_books = {1, 2};
    foreach (slow_books[k]) begin
      place_slow_side(slow_books[k], base);
    end
    offsets = {};
    add_bucket(offsets, 50, 8);
    add_bucket(offsets, 45, 4);
    place_side(9, SIDE_BID, 50, offsets);
    held_merges.delete();
    side_merges.delete();
    prior = merges;
    held_pull(1, SIDE_BID, base);
    held_pull(2, SIDE_BID, base);
    held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
    fork
      clear_rebuild(9, 1, "CLEAR behind slow pulls", held);
    join_none
    repeat (40) @(negedge clk);
    if (dut.u_pull.u_queue.count < 3 || !bookst.clear_hold[1]) begin
      $error("CLEAR behind slow pulls: the held entry left the queue too early for the test");
      errors++;
    end
    wait fork;
    if (side_merges[{SIDE_BID, BOOK_W'(9)}] != 1 || merges < prior + 3) begin
      $error("CLEAR behind slow pulls: the CLEAR went on after %0d merges of book 9, %0d in all",
             side_merges[{SIDE_BID, BOOK_W'(9)}], merges - prior);
      errors++;
    end
    offsets = {};
    add_bucket(offsets, 50, 16);
    add_bucket(offsets, 43, 8);
    place_side(9, SIDE_BID, 50, offsets);
    held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
    wait_merge(prior + 4, "CLEAR behind slow pulls");
    repeat (300) @(negedge clk);
    if (!held_merges.exists(
            {SIDE_BID, BOOK_W'(9)}
        ) || side_merges[{SIDE_BID, BOOK_W'(9)}] != 2) begin
      $error("CLEAR behind slow pulls: book 9 merged %0d times, held view merged %0d",
             side_merges.exists({SIDE_BID, BOOK_W'(9)}) ? side_merges[{SIDE_BID, BOOK_W'(9)}] : 0,
             held_merges.exists({SIDE_BID, BOOK_W'(9)}));
      errors++;
    end else begin
      $display(
          "  CLEAR behind slow pulls: the held view merged behind the slow pulls, then the rebuild's");
    end
    if (dut.u_pull.state != 0 || dut.u_pull.u_queue.count != 0 || !dut.u_pull.u_queue.backlog_empty) begin
      $error("pulls of parked books: pull engine not idle at the end");
      errors++;
    end
  endtask

  // CLEARs that reach S12 or S13 while a held merge of their book is in S11, counted at the merge
  int clear_ahead[2];

  always @(posedge clk) begin
    if (rst_n && dut.u_pull.merge_s11) begin
      for (int k = 0; k < 2; k++) begin
        if (dut.u_pull.u_queue.ahead_clear[k]) begin
          clear_ahead[k]++;
        end
      end
    end
  end

  // A CLEAR issued in each cycle around the merge request of a held pull under busy input, so
  // that it lands in every stage ahead of the merge slot and behind it. The held view merges once
  // with its levels wherever the CLEAR lands, and the CLEAR waits for it.
  task automatic run_clear_merges();
    int     offsets       [$];
    int     prior;
    int     errors_before;
    int     held;
    longint start;
    $display("CLEARs around the merge of a held pull");
    clear_ahead = '{0, 0};
    input_busy  = 1'b1;
    for (int phase = 0; phase < 2 * RESERVE_EVERY; phase++) begin
      offsets = {};
      add_bucket(offsets, 40, 2);
      add_bucket(offsets, 30, 2);
      place_side(9, SIDE_BID, 50, offsets);
      prior         = merges;
      errors_before = merge_errors;
      held_merges.delete();
      held_pull(9, SIDE_BID, 50 * BUCKET_TICKS);
      start = cycle;
      while (!dut.u_pull.slot_req && merges == prior && cycle - start < RUN_TIMEOUT) begin
        @(negedge clk);
      end
      repeat (phase % RESERVE_EVERY) @(negedge clk);
      clear_rebuild(9, phase % PARK_QUEUES, "CLEAR around a held merge", held);
      repeat (30) @(negedge clk);
      if (merges != prior + 1 || !held_merges.exists(
              {SIDE_BID, BOOK_W'(9)}
          ) || count_valid(
              merged
          ) == 0 || merge_errors != errors_before || dut.u_pull.u_queue.count != 0) begin
        $error("CLEAR around a held merge, phase %0d: %0d merges of %0d levels, held merge %0d",
               phase, merges - prior, count_valid(merged), held_merges.exists(
               {SIDE_BID, BOOK_W'(9)}));
        errors++;
      end
    end
    input_busy = 1'b0;
    if (clear_ahead[0] == 0 || clear_ahead[1] == 0) begin
      $error("CLEAR around a held merge: %0d merges met the CLEAR in S12, %0d in S13",
             clear_ahead[0], clear_ahead[1]);
      errors++;
    end else begin
      $display(
          "  CLEAR around a held merge: each held view merged once, %0d met the CLEAR in S12, %0d in S13",
          clear_ahead[0], clear_ahead[1]);
    end
  endtask

  task automatic run_reset();
    int offsets[$];
    $display("reset in mid-recenter");
    offsets = {};
    for (int bucket = 40; bucket < 44; bucket++) add_bucket(offsets, bucket, 1);
    add_bucket(offsets, 80, 1);
    place_side(8, SIDE_BID, 40, offsets);
    trigger(8, SIDE_BID, 1'b1);
    repeat (150) @(posedge clk);
    reset_unit();
    check_idle("reset in mid-recenter");
    offsets = {};
    add_bucket(offsets, 40, 1);
    add_bucket(offsets, 43, 2);
    place_side(9, SIDE_BID, 40, offsets);
    recenter(9, SIDE_BID, 1'b0, SLIDE_LIMIT, "slide after reset");
  endtask

  // Bid best in the top bucket of a window with one level per row and an empty bottom bucket,
  // and a cache of one level, so the slide moves no row and the fill reads eight rows
  task automatic place_sparse_slide(input int book);
    int offsets[$];
    offsets = {};
    for (int bucket = 41; bucket < 44; bucket++) add_bucket(offsets, bucket, LVL_PER_ROW);
    offsets.push_back(44 * BUCKET_TICKS - 1);
    place_side(book, SIDE_BID, 40, offsets);
    cache_size[SIDE_BID][book] = 1;
  endtask

  task automatic run_fills();
    int offsets[$];
    int slots_before;
    $display("release fills");

    // A slide that moves no row reads the rows past the tail in slots of their own
    slots_before = fill_slots;
    place_sparse_slide(3);
    recenter(3, SIDE_BID, 1'b0, SLIDE_LIMIT, "sparse slide");
    $display("  sparse slide: %0d slots with a fill read alone", fill_slots - slots_before);
    if (fill_slots == slots_before) begin
      $error("sparse slide: no slot with a fill read alone");
      errors++;
    end

    // Entering far levels follow the levels that stay, and a tail among the far levels lists
    // only what follows it
    offsets = {};
    add_bucket(offsets, 40, 9);
    add_bucket(offsets, 39, 3);
    add_bucket(offsets, 36, 1);
    place_side(4, SIDE_BID, 40, offsets);
    cache_size[SIDE_BID][4] = 4;
    recenter(4, SIDE_BID, 1'b0, SLIDE_LIMIT, "fill across the entering bucket");
    offsets = {};
    add_bucket(offsets, 40, 40);
    add_bucket(offsets, 39, 5);
    place_side(4, SIDE_BID, 40, offsets);
    cache_size[SIDE_BID][4] = 5;
    recenter(4, SIDE_BID, 1'b0, SLIDE_LIMIT, "fill behind a far tail");

    // An ask jump toward better prices lists the entering levels first
    offsets = {};
    add_bucket(offsets, 40, 7);
    add_bucket(offsets, 41, 5);
    offsets.push_back(38 * BUCKET_TICKS + 20);
    offsets.push_back(38 * BUCKET_TICKS + 40);
    place_side(5, SIDE_ASK, 40, offsets);
    cache_size[SIDE_ASK][5] = 1;
    recenter(5, SIDE_ASK, 1'b1, JUMP_LIMIT, "fill of a jump toward the best");

    // A tail on the worse side of the new window lists nothing
    offsets = {};
    add_bucket(offsets, 43, 8);
    add_bucket(offsets, 40, 2);
    place_side(6, SIDE_BID, 40, offsets);
    cache_size[SIDE_BID][6] = PULL_LEVELS;
    recenter(6, SIDE_BID, 1'b0, SLIDE_LIMIT, "fill behind a tail that left the window");
  endtask

  // Slide and jump times with busy input and both engines at work
  task automatic run_timing();
    int offsets[$];
    $display("times with busy input (engine slots one in %0d)", RESERVE_EVERY);
    input_busy = 1'b1;

    // Slides: a full bucket leaves, a full bucket enters
    offsets = {};
    for (int bucket = 40; bucket < 44; bucket++) add_bucket(offsets, bucket, 1);
    place_side(1, SIDE_BID, 40, offsets);
    recenter(1, SIDE_BID, 1'b0, SLIDE_LIMIT, "busy bid slide up");
    offsets = {};
    add_bucket(offsets, 40, 1);
    add_bucket(offsets, 39, 1);
    add_bucket(offsets, 38, 1);
    place_side(2, SIDE_BID, 40, offsets);
    recenter(2, SIDE_BID, 1'b0, SLIDE_LIMIT, "busy bid slide down");

    // Two slides at once, each pulling a full bucket
    for (int k = 0; k < 2; k++) begin
      offsets = {};
      add_bucket(offsets, 40, 1);
      add_bucket(offsets, 39, 1);
      add_bucket(offsets, 37, 2);
      place_side(5 + k, SIDE_ASK, 37, offsets);
      offsets = {};
      add_bucket(offsets, 40, 1);
      add_bucket(offsets, 39, 1);
      add_bucket(offsets, 38, 1);
      place_side(5 + k, SIDE_BID, 40, offsets);
    end
    two_moves(5, SIDE_BID, 6, SIDE_BID, 1'b0, SLIDE_LIMIT, "busy concurrent slides");

    // Sparse slides that move no row: every fill read needs a slot of its own
    for (int k = 0; k < 2; k++) begin
      place_sparse_slide(5 + k);
    end
    recenter(5, SIDE_BID, 1'b0, SLIDE_LIMIT, "busy sparse slide");
    place_sparse_slide(5);
    two_moves(5, SIDE_BID, 6, SIDE_BID, 1'b0, SLIDE_LIMIT, "busy sparse slides at once");

    // Two jumps at once
    place_heavy_jumps(3, 4);
    two_jumps(3, SIDE_ASK, 4, SIDE_BID, "busy concurrent jumps");

    // Two jumps at once into empty windows, each pulling three full buckets
    for (int k = 0; k < 2; k++) begin
      offsets = {};
      for (int bucket = 100; bucket < 104; bucket++) add_bucket(offsets, bucket, 1);
      place_side(9 + k, SIDE_ASK, 40, offsets);
      cache_empty[SIDE_ASK][9+k] = 1'b1;
    end
    two_jumps(9, SIDE_ASK, 10, SIDE_ASK, "busy full pulls at once");
    input_busy = 1'b0;
  endtask

  // Random sides on several books at once, with random claim delays and queue shortage
  task automatic run_soak(input int rounds);
    int moves;
    $display("random recenters on several books at once");
    moves = 0;
    for (int round = 0; round < rounds; round++) begin
      int books [$];
      int sides [$];
      int starts[$];
      int priors[$];
      int count;
      count       = $urandom_range(4, 1);
      input_busy  = $urandom_range(1);
      queues_free = $urandom_range(PARK_QUEUES, 1);
      for (int k = 0; k < count; k++) begin
        int offsets[$];
        int start;
        int best_bucket;
        logic side;
        side = $urandom_range(1);
        start = $urandom_range(200, 12);
        offsets = {};
        best_bucket = start + $urandom_range(3);
        if ($urandom_range(5) == 0) begin
          best_bucket = (side == SIDE_ASK) ? start - $urandom_range(8, 1) :
              start + $urandom_range(11, 4);
        end else if ($urandom_range(5) == 0) begin
          best_bucket = (side == SIDE_ASK) ? start + $urandom_range(12, 4) :
              start - $urandom_range(9, 1);
        end
        for (int level = 0; level < $urandom_range(60, 1); level++) begin
          int bucket;
          bucket = (side == SIDE_ASK) ? best_bucket + $urandom_range(6) :
              best_bucket - $urandom_range(6);
          offsets.push_back(bucket * BUCKET_TICKS + $urandom_range(BUCKET_TICKS - 1));
        end
        offsets.push_back(best_bucket * BUCKET_TICKS + ((side == SIDE_ASK) ? 0 : BUCKET_TICKS - 1));
        place_side(k + 1, side, start, offsets);
        books.push_back(k + 1);
        sides.push_back(side);
        starts.push_back(expected_start(k + 1, side));
        priors.push_back(done_count[k+1]);
      end
      for (int k = 0; k < count; k++) begin
        trigger(books[k], sides[k], 1'b0);
        if ($urandom_range(3) == 0) begin
          trigger(books[k], sides[k], 1'b0);
        end
      end
      for (int k = 0; k < count; k++) begin
        wait_done(books[k], priors[k] + 1, "random recenters");
      end
      while (!dut.idle[0] || !dut.idle[1] || dut.head_valid) begin
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
      for (int k = 0; k < count; k++) begin
        check_side_quiet(books[k], sides[k], starts[k], "random recenters");
        moves++;
      end
    end
    input_busy  = 1'b0;
    queues_free = QUEUES_FREE;
    $display("  random recenters: %0d sides checked, %0d slides and %0d jumps counted so far",
             moves, slides, jumps);
  endtask

  // The largest jumps: ADDs filled three buckets above a full window before the claim, so each
  // jump evicts 256 levels and pulls 192
  task automatic run_largest();
    int offsets[$];
    $display("largest jumps with busy input");
    input_busy = 1'b1;
    for (int k = 0; k < 2; k++) begin
      offsets = {};
      for (int bucket = 40; bucket < 44; bucket++) add_bucket(offsets, bucket, 1);
      for (int bucket = 50; bucket < 54; bucket++) add_bucket(offsets, bucket, 1);
      place_side(7 + k, SIDE_BID, 40, offsets);
    end
    recenter(7, SIDE_BID, 1'b1, JUMP_LIMIT, "largest jump alone");
    for (int k = 0; k < 2; k++) begin
      offsets = {};
      for (int bucket = 40; bucket < 44; bucket++) add_bucket(offsets, bucket, 1);
      for (int bucket = 50; bucket < 54; bucket++) add_bucket(offsets, bucket, 1);
      place_side(7 + k, SIDE_BID, 40, offsets);
    end
    two_jumps(7, SIDE_BID, 8, SIDE_BID, "largest jumps at once");
    input_busy = 1'b0;
  endtask

  // Watchdog
  initial begin
    #(2 * 4000000);
    $error("watchdog: the test did not finish");
    $fatal(1, "FAIL tb_recenter");
  end

  initial begin
    errors              = 0;
    fills               = 0;
    fill_errors         = 0;
    fill_levels         = 0;
    fill_slots          = 0;
    aside_filled        = 0;
    far_capacity        = 1 << 30;
    input_busy          = 1'b0;
    input_rate          = 30;
    queues_free         = QUEUES_FREE;
    slides              = 0;
    jumps               = 0;
    trig_waits          = 0;
    merges              = 0;
    merge_errors        = 0;
    stale_lookups       = 0;
    quiet_checks        = 1'b0;
    rc.trig             = 1'b0;
    rc.pull_req         = 1'b0;
    rc.pull_wait        = 1'b0;
    rc.pull_second_req  = 1'b0;
    rc.pull_second_from = '0;
    for (int book = 0; book < NUM_BOOKS; book++) begin
      epochs[book]      = EPOCH_W'($urandom());
      done_count[book]  = 0;
      stale_count[book] = 0;
      last_cycles[book] = 0;
      for (int side = 0; side < 2; side++) begin
        win[side][book]           = '0;
        bits[side][book]          = '0;
        cache_empty[side][book]   = 1'b0;
        cache_size[side][book]    = PULL_LEVELS;
        pull_from_of[side][book]  = 0;
        pull_from_alt[side][book] = -1;
      end
    end
    $display("recenter unit test: %0d books, %0d-tick window, %0d-tick buckets", NUM_BOOKS,
             WIN_TICKS, BUCKET_TICKS);
    reset_unit();
    if ($test$plusargs("largest")) begin
      run_largest();
    end else begin
      run_slides();
      run_jumps();
      run_move_kinds();
      run_concurrent();
      run_third();
      run_both_sides();
      run_covered();
      run_far_full();
      run_fills();
      run_pulls();
      run_late_pulls();
      run_pair_pulls();
      run_claimed_pulls();
      run_dropped_pulls();
      run_clear_merges();
      run_timing();
      run_soak(150);
      run_reset();
    end
    $display("%0d slides and %0d jumps counted", slides, jumps);
    $display(
        "%0d release fills checked with %0d levels listed, %0d errors, %0d slots with a fill read alone",
        fills, fill_levels, fill_errors, fill_slots);
    if (fills == 0) begin
      $error("no release fill was checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_recenter");
    end else begin
      $display("FAIL tb_recenter: %0d errors", errors);
    end
    $finish;
  end

endmodule
