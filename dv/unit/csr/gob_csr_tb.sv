// Control register unit test

module gob_csr_tb;
  import gob_pkg::*;

  import "DPI-C" function int unsigned gob_reg(input string name);
  import "DPI-C" function int unsigned gob_cnt_addr(
    input int unsigned index,
    input int unsigned hi
  );

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned INIT_CYCLES = 60;
  localparam int unsigned WALK_TAIL = 40;
  localparam int unsigned TRAFFIC_CYCLES = 3_000;
  localparam int unsigned COUNTERS = 64;

  logic                 clk;
  logic                 rst_n;
  logic                 init_done_all;

  logic                 awvalid;
  logic                 awready;
  logic [  AXIL_AW-1:0] awaddr;
  logic                 wvalid;
  logic                 wready;
  logic [  AXIL_DW-1:0] wdata;
  logic [AXIL_DW/8-1:0] wstrb;
  logic                 bvalid;
  logic                 bready;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [  AXIL_AW-1:0] araddr;
  logic                 rvalid;
  logic                 rready;
  logic [  AXIL_DW-1:0] rdata;
  logic [          1:0] rresp;
  logic                 irq;
  logic                 csr_init_done;

  gob_pipe_if pipe ();
  gob_cfg_if cfg ();
  gob_bookctl_if bookctl ();
  gob_stat_if stat ();
  gob_book_if book ();
  gob_view_if view ();
  gob_bookst_if bookst ();

  int unsigned                   errors;
  int unsigned                   cycle;

  // Reference state of the units behind the bus
  gob_dir_entry_t                dir_mem         [int unsigned];
  logic            [PRICE_W-1:0] base_mem        [int unsigned];
  gob_state_e                    book_state      [int unsigned];
  logic                          dir_req_seen;
  int unsigned                   dir_writes;
  int unsigned                   stale_marks     [int unsigned];

  // Reference counters and exception queue
  longint unsigned               model_count     [COUNTERS];
  logic            [      124:0] model_excq      [       $];
  int unsigned                   model_slide_max;
  int unsigned                   model_jump_max;

  // Reference per-book counters, kept for a few books that the slots use
  localparam int unsigned COUNTED_BOOKS = 6;
  int unsigned       model_applied                 [COUNTED_BOOKS];
  int unsigned       model_rejected                [COUNTED_BOOKS];
  int unsigned       model_updates                 [COUNTED_BOOKS];
  logic        [5:0] model_causes                  [    NUM_BOOKS];
  int unsigned       traffic_books = COUNTED_BOOKS;
  int unsigned       shared_reads;

  gob_csr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_all (init_done_all),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq),
      .pipe          (pipe.unit),
      .cfg           (cfg.csr),
      .bookctl       (bookctl.csr),
      .stat          (stat.csr),
      .book          (book.reader),
      .view          (view.reader),
      .bookst        (bookst.csr),
      .init_done     (csr_init_done)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL gob_csr_tb: watchdog after %0d cycles", cycle);
    end
  end

  // Count the cycles with a response offered before the slave saw the walk end
  logic        walk_ended_q;
  int unsigned walk_responses;

  always @(posedge clk) begin
    walk_ended_q <= init_done_all;
  end

  always @(negedge clk) begin
    if (rst_n && (rvalid || bvalid) && !walk_ended_q) begin
      walk_responses++;
    end
  end

  // Report a mismatch
  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // Address and value of a header name
  function automatic logic [AXIL_AW-1:0] addr(input string name);
    int unsigned value;
    value = gob_reg(name);
    if (value == 32'hFFFF_FFFF) begin
      $fatal(1, "FAIL gob_csr_tb: %s missing from the lookup", name);
    end
    return AXIL_AW'(value);
  endfunction

  // Send the write address at a negedge, hold until taken
  task automatic send_aw(input logic [AXIL_AW-1:0] address, input int unsigned delay);
    repeat (delay) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic send_w(input logic [AXIL_DW-1:0] data, input logic [3:0] strobe,
                        input int unsigned delay);
    repeat (delay) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strobe;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
    wstrb  = 'x;
  endtask

  // One write, channels in a chosen order, response taken after a random wait
  task automatic bus_write(input logic [AXIL_AW-1:0] address, input logic [AXIL_DW-1:0] data,
                           input logic [3:0] strobe, output logic [1:0] resp,
                           input int unsigned order = 0);
    int unsigned aw_delay;
    int unsigned w_delay;
    aw_delay = (order == 2) ? 3 : 0;
    w_delay  = (order == 1) ? 3 : 0;
    fork
      send_aw(address, aw_delay);
      send_w(data, strobe, w_delay);
      begin
        while (!bvalid) @(negedge clk);
        repeat ($urandom_range(
            0, 3
        )) begin
          @(negedge clk);
          if (!bvalid) begin
            errors++;
            $error("bvalid dropped before bready");
          end
        end
        bready = 1'b1;
        resp   = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  // One read, response taken after a random wait
  task automatic bus_read(input logic [AXIL_AW-1:0] address, output logic [AXIL_DW-1:0] data,
                          output logic [1:0] resp);
    arvalid = 1'b1;
    araddr  = address;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    while (!rvalid) @(negedge clk);
    repeat ($urandom_range(
        0, 3
    )) begin
      @(negedge clk);
      if (!rvalid) begin
        errors++;
        $error("rvalid dropped before rready");
      end
    end
    rready = 1'b1;
    data   = rdata;
    resp   = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Checked accesses
  task automatic expect_read(input string what, input logic [AXIL_AW-1:0] address,
                             input logic [31:0] want, input logic [1:0] want_resp = 2'b00);
    logic [31:0] data;
    logic [ 1:0] resp;
    bus_read(address, data, resp);
    check({what, " resp"}, 64'(resp), 64'(want_resp));
    check({what, " data"}, 64'(data), 64'(want));
  endtask

  task automatic expect_write(input string what, input logic [AXIL_AW-1:0] address,
                              input logic [31:0] data, input logic [1:0] want_resp = 2'b00,
                              input logic [3:0] strobe = 4'hF, input int unsigned order = 0);
    logic [1:0] resp;
    bus_write(address, data, strobe, resp, order);
    check({what, " resp"}, 64'(resp), 64'(want_resp));
  endtask

  // Directory and base side of the ingress unit
  initial begin
    cfg.dir_ack    = 1'b0;
    cfg.dir_rdata  = '0;
    cfg.base_ack   = 1'b0;
    cfg.base_rdata = '0;
    dir_req_seen   = 1'b0;
  end

  always begin
    @(negedge clk);
    if (cfg.dir_req && !cfg.dir_ack) begin
      dir_req_seen = 1'b1;
      if (!init_done_all) begin
        errors++;
        $error("directory request before the init walk ended");
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (cfg.dir_we) begin
        dir_mem[cfg.dir_locate] = cfg.dir_wdata;
        dir_writes++;
      end
      cfg.dir_rdata = dir_mem.exists(cfg.dir_locate) ? dir_mem[cfg.dir_locate] : '0;
      cfg.dir_ack   = 1'b1;
      @(negedge clk);
      cfg.dir_ack   = 1'b0;
      cfg.dir_rdata = 'x;
    end
  end

  always begin
    @(negedge clk);
    if (cfg.base_req && !cfg.base_ack) begin
      if (!init_done_all) begin
        errors++;
        $error("base request before the init walk ended");
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (cfg.base_we) begin
        base_mem[cfg.base_book] = cfg.base_wdata;
      end
      cfg.base_rdata = base_mem.exists(cfg.base_book) ? base_mem[cfg.base_book] : '0;
      cfg.base_ack   = 1'b1;
      @(negedge clk);
      cfg.base_ack   = 1'b0;
      cfg.base_rdata = 'x;
    end
  end

  // Book state side of the snapshot unit, epoch taken from the book number
  initial begin
    bookctl.ack = 1'b0;
    bookctl.state = ST_LIVE;
    bookctl.epoch = '0;
    bookctl.rebuild_stale = 1'b0;
  end

  always begin
    @(negedge clk);
    if (bookctl.req && !bookctl.ack) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (bookctl.mark_stale) begin
        book_state[bookctl.book] = ST_STALE;
        stale_marks[bookctl.book] = stale_marks.exists(bookctl.book) ?
            stale_marks[bookctl.book] + 1 : 1;
      end
      bookctl.state = book_state.exists(bookctl.book) ? book_state[bookctl.book] : ST_LIVE;
      bookctl.epoch = EPOCH_W'(bookctl.book + 5);
      bookctl.rebuild_stale = bookctl.book[0];
      bookctl.ack = 1'b1;
      @(negedge clk);
      bookctl.ack = 1'b0;
    end
  end

  // Clear the slots and pulses
  task automatic quiet_pipe();
    for (int stage = 1; stage <= STAGES; stage++) begin
      pipe.s[stage] = '0;
    end
    pipe.ord_fwd_sel      = '0;
    pipe.lvl_fwd_sel      = '0;
    pipe.side_older       = '0;
    stat.stall_replace    = 1'b0;
    stat.stall_engine     = 1'b0;
    stat.stall_replay     = 1'b0;
    stat.stall_park_full  = 1'b0;
    stat.stash_used       = '0;
    stat.kick             = 1'b0;
    stat.upd_sent         = 1'b0;
    stat.upd_direct       = 1'b0;
    stat.upd_conflated    = 1'b0;
    stat.stall_clear_wait = 1'b0;
    stat.trig_wait        = 1'b0;
    stat.slide_done       = 1'b0;
    stat.jump_done        = 1'b0;
    stat.rc_cycles        = '0;
    stat.pull_late        = 1'b0;
    book.gap              = 1'b0;
    view.valid            = 1'b0;
    view.side_mask        = '0;
    view.book             = '0;
    bookst.rc_stale       = 1'b0;
    bookst.rc_stale_book  = '0;
  endtask

  // A random slot of one kind
  function automatic gob_slot_t random_slot();
    gob_slot_t slot;
    slot              = '0;
    slot.valid        = ($urandom_range(0, 3) != 0);
    slot.kind         = gob_slot_kind_e'($urandom_range(0, 3));
    slot.replay       = ($urandom_range(0, 7) == 0);
    slot.tracked      = ($urandom_range(0, 3) != 0);
    slot.parked       = ($urandom_range(0, 15) == 0);
    slot.gap          = ($urandom_range(0, 3) == 0);
    slot.book         = BOOK_W'($urandom);
    slot.evt.etype    = 4'($urandom_range(0, 9));
    slot.evt.locate   = 16'($urandom);
    slot.evt.order_id = {$urandom, $urandom};
    slot.evt.seq      = $urandom;
    return slot;
  endfunction

  // Queue an entry in the reference, S12 ahead of S6
  function automatic logic [124:0] excq_entry(input gob_slot_t slot, input logic [3:0] reason);
    return {slot.evt.seq, slot.evt.order_id, 9'(slot.book), slot.evt.locate, reason};
  endfunction

  task automatic model_push(input logic [124:0] entry);
    if (model_excq.size() < EXCQ_DEPTH) begin
      model_excq.push_back(entry);
    end else begin
      model_count[gob_reg("GOB_CNT_EXCQ_DROP")]++;
    end
  endtask

  // A slot of the counted books for S10, moved on to S12 two cycles later
  function automatic gob_slot_t book_slot(input int unsigned late_percent);
    gob_slot_t slot;
    slot                = random_slot();
    slot.book           = BOOK_W'($urandom_range(0, traffic_books - 1));
    slot.eng            = '0;
    slot.eng.book       = BOOK_W'($urandom_range(0, traffic_books - 1));
    slot.eng.pull_merge = ($urandom_range(0, 1) == 0);
    slot.eng.side_zero  = ($urandom_range(0, 1) == 0);
    slot.engine         = gob_engine_e'($urandom_range(0, ENGINES - 1));
    slot.exc            = ($urandom_range(0, 3) == 0) ? gob_exc_e'($urandom_range(1, 6)) : EXC_NONE;
    slot.lvl_overflow   = ($urandom_range(0, 99) < late_percent);
    slot.far_full       = !slot.lvl_overflow && ($urandom_range(0, 99) < late_percent);
    return slot;
  endfunction

  // Count the S12 slot and its published sides in the reference
  // A CLEAR counts as applied with the snapshot engine's zeroing slot that applies it, not
  // with its own slot.
  task automatic model_book_slot(input gob_slot_t slot, input logic valid, input logic [1:0] mask);
    int unsigned counted;
    bit          counts;
    bit          apply;
    apply = slot.kind == SLOT_ENGINE && slot.engine == ENG_SNAP && slot.eng.side_zero;
    counts = slot.valid && ((slot.tracked && slot.kind != SLOT_ENGINE)
                            || (slot.kind == SLOT_ENGINE && slot.eng.pull_merge) || apply);
    counted = (slot.kind == SLOT_ENGINE) ? slot.eng.book : slot.book;
    if (counts) begin
      if (slot.kind == SLOT_EVENT && slot.tracked) begin
        if (slot.exc != EXC_NONE) model_rejected[counted]++;
        else if (slot.evt.etype != EV_CLEAR) model_applied[counted]++;
      end
      if (apply) model_applied[counted]++;
      if (valid) model_updates[counted] += 32'(mask[0]) + 32'(mask[1]);
    end
    if (slot.valid && slot.tracked && !slot.parked
        && (slot.kind == SLOT_EVENT || slot.kind == SLOT_REPLACE_ADD)) begin
      if (slot.exc == EXC_PRICE_RANGE) model_causes[slot.book][0] = 1'b1;
      if (slot.lvl_overflow) model_causes[slot.book][1] = 1'b1;
      if (slot.far_full) model_causes[slot.book][2] = 1'b1;
    end
  endtask

  // Drive random slots and pulses, count them in the reference
  task automatic run_traffic(input int unsigned cycles, input int unsigned exc_percent);
    gob_slot_t s2;
    gob_slot_t s4;
    gob_slot_t s6;
    gob_slot_t s12;
    logic [1:0] mask;
    int unsigned acc_index;
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      s2 = random_slot();
      s4 = random_slot();
      s6 = random_slot();
      s6.exc = ($urandom_range(0, 99) < exc_percent) ? gob_exc_e'($urandom_range(1, 6)) : EXC_NONE;
      pipe.s[2] = s2;
      pipe.s[4] = s4;
      pipe.s[6] = s6;
      pipe.s[12] = pipe.s[11];
      pipe.s[11] = pipe.s[10];
      pipe.s[10] = book_slot(exc_percent);
      s12 = pipe.s[12];
      mask = 2'($urandom);
      view.valid = ($urandom_range(0, 1) == 0);
      view.side_mask = mask;
      view.book = (s12.kind == SLOT_ENGINE) ? s12.eng.book : s12.book;
      book.gap = ($urandom_range(0, 3) == 0);
      stat.stall_replace = ($urandom_range(0, 3) == 0);
      stat.stall_engine = ($urandom_range(0, 3) == 0);
      stat.stall_replay = ($urandom_range(0, 3) == 0);
      stat.stall_park_full = ($urandom_range(0, 3) == 0);
      stat.stall_clear_wait = ($urandom_range(0, 3) == 0);
      stat.trig_wait = ($urandom_range(0, 3) == 0);
      stat.pull_late = ($urandom_range(0, 3) == 0);
      stat.slide_done = ($urandom_range(0, 15) == 0);
      stat.jump_done = !stat.slide_done && ($urandom_range(0, 15) == 0);
      stat.rc_cycles = 16'($urandom);
      stat.kick = ($urandom_range(0, 3) == 0);
      stat.upd_sent = ($urandom_range(0, 1) == 0);
      stat.upd_direct = ($urandom_range(0, 1) == 0);
      stat.upd_conflated = ($urandom_range(0, 1) == 0);
      bookst.rc_stale = ($urandom_range(0, 31) == 0);
      bookst.rc_stale_book = BOOK_W'($urandom_range(0, COUNTED_BOOKS - 1));

      if (s2.valid && s2.kind == SLOT_EVENT && !s2.replay) begin
        acc_index = (s2.evt.etype >= 1 && s2.evt.etype <= 7) ? s2.evt.etype : 0;
        model_count[acc_index]++;
      end
      if (s4.valid && s4.kind == SLOT_EVENT && !s4.replay && !s4.tracked) begin
        model_count[gob_reg("GOB_CNT_UNTRACKED")]++;
      end
      if (book.gap) model_count[gob_reg("GOB_CNT_SEQ_GAP")]++;
      if (stat.stall_replace) model_count[gob_reg("GOB_CNT_STALL_REPLACE")]++;
      if (stat.stall_engine) model_count[gob_reg("GOB_CNT_STALL_ENGINE")]++;
      if (stat.stall_replay) model_count[gob_reg("GOB_CNT_STALL_REPLAY")]++;
      if (stat.stall_park_full) model_count[gob_reg("GOB_CNT_STALL_PARK_FULL")]++;
      if (stat.stall_clear_wait) model_count[gob_reg("GOB_CNT_STALL_CLEAR_WAIT")]++;
      if (stat.trig_wait) model_count[gob_reg("GOB_CNT_TRIG_WAIT")]++;
      if (stat.pull_late) model_count[gob_reg("GOB_CNT_PULL_LATE")]++;
      if (stat.slide_done) begin
        model_count[gob_reg("GOB_CNT_SLIDE_DONE")]++;
        if (stat.rc_cycles > model_slide_max) model_slide_max = stat.rc_cycles;
      end
      if (stat.jump_done) begin
        model_count[gob_reg("GOB_CNT_JUMP_DONE")]++;
        if (stat.rc_cycles > model_jump_max) model_jump_max = stat.rc_cycles;
      end
      if (bookst.rc_stale) begin
        model_count[gob_reg("GOB_CNT_FAR_FULL_ENGINE")]++;
        model_causes[bookst.rc_stale_book][4] = 1'b1;
      end
      if (stat.kick) model_count[gob_reg("GOB_CNT_KICK")]++;
      if (stat.upd_sent) model_count[gob_reg("GOB_CNT_UPD_SENT")]++;
      if (stat.upd_direct) model_count[gob_reg("GOB_CNT_UPD_DIRECT")]++;
      if (stat.upd_conflated) model_count[gob_reg("GOB_CNT_UPD_CONFLATED")]++;

      if (s12.valid && s12.tracked && !s12.parked && s12.lvl_overflow) begin
        model_count[gob_reg("GOB_CNT_EXC_BASE")+EXC_LEVEL_OVERFLOW]++;
        model_push(excq_entry(s12, EXC_LEVEL_OVERFLOW));
      end else if (s12.valid && s12.tracked && !s12.parked && s12.far_full) begin
        model_count[gob_reg("GOB_CNT_EXC_BASE")+EXC_FAR_FULL]++;
        model_push(excq_entry(s12, EXC_FAR_FULL));
      end
      if (s6.valid && s6.tracked && !s6.parked && s6.exc != EXC_NONE) begin
        model_count[gob_reg("GOB_CNT_EXC_BASE")+s6.exc]++;
        model_push(excq_entry(s6, s6.exc));
      end
      model_book_slot(s12, view.valid, mask);
    end
    @(negedge clk);
    quiet_pipe();
    repeat (4) @(negedge clk);
  endtask

  // Per-book counters and causes against the reference
  task automatic check_books(input string phase);
    for (int unsigned index = 0; index < COUNTED_BOOKS; index++) begin
      expect_write("BOOK_SEL", addr("GOB_BOOK_SEL"), index);
      expect_read($sformatf("%s book %0d applied", phase, index), addr("GOB_BOOK_APPLIED"),
                  model_applied[index]);
      expect_read($sformatf("%s book %0d rejected", phase, index), addr("GOB_BOOK_REJECTED"),
                  model_rejected[index]);
      expect_read($sformatf("%s book %0d updates", phase, index), addr("GOB_BOOK_UPDATES"),
                  model_updates[index]);
      expect_read($sformatf("%s book %0d causes", phase, index), addr("GOB_BOOK_CAUSES"),
                  32'(model_causes[index]));
    end
    expect_read({phase, " slide max"}, addr("GOB_RC_SLIDE_MAX"), model_slide_max);
    expect_read({phase, " jump max"}, addr("GOB_RC_JUMP_MAX"), model_jump_max);
  endtask

  // Clear the per-book reference
  function automatic void model_clear_books();
    for (int unsigned index = 0; index < COUNTED_BOOKS; index++) begin
      model_applied[index]  = 0;
      model_rejected[index] = 0;
      model_updates[index]  = 0;
    end
    for (int unsigned index = 0; index < NUM_BOOKS; index++) model_causes[index] = '0;
    model_slide_max = 0;
    model_jump_max  = 0;
  endfunction

  // Every counter against the reference, LO then HI
  task automatic check_counters(input string phase);
    int unsigned index;
    bit          present;
    for (index = 0; index < COUNTERS; index++) begin
      present = (index <= gob_reg("GOB_CNT_GLOBAL_LAST")) ||
          (index > gob_reg("GOB_CNT_EXC_BASE") && index <= gob_reg("GOB_CNT_EXC_BASE") + 8);
      if (present) begin
        expect_read($sformatf("%s counter %0d LO", phase, index), AXIL_AW'(gob_cnt_addr(index, 0)),
                    model_count[index][31:0]);
        expect_read($sformatf("%s counter %0d HI", phase, index), AXIL_AW'(gob_cnt_addr(index, 1)),
                    model_count[index][63:32]);
      end else begin
        expect_read($sformatf("counter %0d unmapped", index), AXIL_AW'(gob_cnt_addr(index, 0)),
                    32'd0, 2'b10);
      end
    end
  endtask

  // Write one directory entry and check the response and the stale marks of its book
  task automatic map_locate(input string what, input int unsigned locate, input int unsigned book,
                            input bit valid, input logic [1:0] want_resp, input int unsigned marks);
    int unsigned writes;
    writes = dir_writes;
    expect_write({what, " DIR_SEL"}, addr("GOB_DIR_SEL"), locate);
    expect_write(what, addr("GOB_DIR_ENTRY"), (valid ? 32'h8000_0000 : 32'd0) | book, want_resp);
    check({what, " directory written"}, 64'(dir_writes - writes), 64'(want_resp == 2'b00));
    check({what, " stale marks"}, 64'(stale_marks.exists(book) ? stale_marks[book] : 0),
          64'(marks));
  endtask

  // Pop every queued entry and compare its fields
  task automatic drain_excq();
    logic [124:0] entry;
    int unsigned number;
    number = 0;
    expect_read("queue count", addr("GOB_EXCQ_COUNT"), 32'(model_excq.size()));
    while (model_excq.size() != 0) begin
      entry = model_excq.pop_front();
      expect_read($sformatf("entry %0d reason", number), addr("GOB_EXCQ_REASON"), 32'(entry[3:0]));
      expect_read($sformatf("entry %0d locate", number), addr("GOB_EXCQ_LOCATE"), 32'(entry[19:4]));
      expect_read($sformatf("entry %0d book", number), addr("GOB_EXCQ_BOOK"), 32'(entry[28:20]));
      expect_read($sformatf("entry %0d order lo", number), addr("GOB_EXCQ_ORDER_LO"), entry[60:29]);
      expect_read($sformatf("entry %0d order hi", number), addr("GOB_EXCQ_ORDER_HI"), entry[92:61]);
      expect_read($sformatf("entry %0d seq", number), addr("GOB_EXCQ_SEQ"), entry[124:93]);
      expect_write("pop", addr("GOB_EXCQ_POP"), 32'd1);
      number++;
    end
    expect_read("queue empty", addr("GOB_EXCQ_COUNT"), 32'd0);
    expect_read("empty head reason", addr("GOB_EXCQ_REASON"), 32'd0);
  endtask

  // Reset, then make one access while the walk runs. The walk ends WALK_TAIL cycles after the
  // register unit's own RAM walks, so an access that waits only for those still answers early.
  task automatic walk_access(input string what, input bit write, input string name,
                             input logic [31:0] data, input bit held);
    logic [31:0] got;
    logic [ 1:0] resp;
    init_done_all = 1'b0;
    rst_n         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    walk_responses = 0;
    fork
      begin
        wait (csr_init_done);
        repeat (WALK_TAIL) @(negedge clk);
        init_done_all = 1'b1;
      end
      begin
        if (write) begin
          bus_write(addr(name), data, 4'hF, resp);
        end else begin
          bus_read(addr(name), got, resp);
          check({what, " data"}, 64'(got), 64'(data));
        end
        check({what, " resp"}, 64'(resp), 64'd0);
        if (held && walk_responses != 0) begin
          errors++;
          $error("%s answered during the init walk", what);
        end
        if (!held && walk_responses == 0) begin
          errors++;
          $error("%s waited for the end of the init walk", what);
        end
      end
    join
  endtask

  // Test sequence
  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] write_resp;
    logic [31:0] read_data;
    logic [ 1:0] read_resp;

    errors        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    init_done_all = 1'b0;
    awvalid       = 1'b0;
    wvalid        = 1'b0;
    bready        = 1'b0;
    arvalid       = 1'b0;
    rready        = 1'b0;
    awaddr        = '0;
    wdata         = '0;
    wstrb         = '0;
    araddr        = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      model_count[index] = 0;
    end
    model_clear_books();
    dir_writes = 0;
    quiet_pipe();

    $display("gob_csr_tb: reset");
    repeat (5) begin
      @(negedge clk);
      if (awready || wready || arready) begin
        errors++;
        $error("ready during reset");
      end
    end
    rst_n = 1'b1;

    // Wait a cycle after the release before the first access. The bus tasks read ready in the
    // time step in which they raise valid, and a ready that rises with the release in that same
    // step is a race that Verilator resolves to low, so the transfer was never seen taken.
    @(negedge clk);

    // Hold a RAM access until the walk ends
    $display("gob_csr_tb: access during the init walk");
    fork
      begin
        repeat (INIT_CYCLES) @(negedge clk);
        init_done_all = 1'b1;
      end
      begin
        expect_read("ID before init", addr("GOB_ID"), gob_reg("GOB_ID_VALUE"));
        expect_read("STATUS before init", addr("GOB_STATUS"), 32'd0);
        expect_read("DIR_ENTRY held", addr("GOB_DIR_ENTRY"), 32'd0);
        if (cycle < INIT_CYCLES) begin
          errors++;
          $error("directory read answered during the walk");
        end
      end
    join
    check("directory request made", 64'(dir_req_seen), 64'd1);
    check("csr init done", 64'(csr_init_done), 64'd1);

    // Identification and build sizes
    $display("gob_csr_tb: identification");
    expect_read("ID", addr("GOB_ID"), gob_reg("GOB_ID_VALUE"));
    expect_read("VERSION", addr("GOB_VERSION"), gob_reg("GOB_VERSION_VALUE"));
    expect_read("STATUS", addr("GOB_STATUS"), gob_reg("GOB_STATUS_INIT_DONE_MASK"));
    expect_read("BUILD_BOOKS", addr("GOB_BUILD_BOOKS"), NUM_BOOKS);
    expect_read("BUILD_WIN_TICKS", addr("GOB_BUILD_WIN_TICKS"), WIN_TICKS);
    expect_read("BUILD_LOCATES", addr("GOB_BUILD_LOCATES"), DIR_LOCATES);
    expect_read("BUILD_ORDERS", addr("GOB_BUILD_ORDERS"), ORD_ENTRIES);

    // Channel orders and strobes
    $display("gob_csr_tb: write channel orders");
    expect_write("SCRATCH together", addr("GOB_SCRATCH"), 32'h1234_5678, 2'b00, 4'hF, 0);
    expect_read("SCRATCH", addr("GOB_SCRATCH"), 32'h1234_5678);
    expect_write("SCRATCH aw first", addr("GOB_SCRATCH"), 32'hCAFE_0001, 2'b00, 4'hF, 1);
    expect_read("SCRATCH", addr("GOB_SCRATCH"), 32'hCAFE_0001);
    expect_write("SCRATCH w first", addr("GOB_SCRATCH"), 32'hBEEF_0002, 2'b00, 4'hF, 2);
    expect_read("SCRATCH", addr("GOB_SCRATCH"), 32'hBEEF_0002);
    expect_write("SCRATCH partial", addr("GOB_SCRATCH"), 32'h0, 2'b10, 4'h3);
    expect_read("SCRATCH kept", addr("GOB_SCRATCH"), 32'hBEEF_0002);

    // Errors
    $display("gob_csr_tb: error responses");
    expect_read("unmapped 0x0018", 16'h0018, 32'd0, 2'b10);
    expect_read("unmapped 0x0FFC", 16'h0FFC, 32'd0, 2'b10);
    expect_read("unmapped 0xFFFC", 16'hFFFC, 32'd0, 2'b10);
    expect_write("write unmapped", 16'h0400, 32'd1, 2'b10);
    expect_write("write ID", addr("GOB_ID"), 32'd1, 2'b10);
    expect_write("write STATUS", addr("GOB_STATUS"), 32'd1, 2'b10);
    expect_write("write counter", AXIL_AW'(gob_cnt_addr(1, 0)), 32'd1, 2'b10);
    expect_write("write EXCQ_SEQ", addr("GOB_EXCQ_SEQ"), 32'd1, 2'b10);
    expect_read("ID after errors", addr("GOB_ID"), gob_reg("GOB_ID_VALUE"));

    // Read and write at once
    $display("gob_csr_tb: read and write together");
    fork
      bus_write(addr("GOB_SCRATCH"), 32'h5555_AAAA, 4'hF, write_resp, 0);
      bus_read(addr("GOB_VERSION"), read_data, read_resp);
    join
    check("parallel write resp", 64'(write_resp), 64'd0);
    check("parallel read", 64'(read_data), 64'(gob_reg("GOB_VERSION_VALUE")));
    expect_read("SCRATCH after parallel", addr("GOB_SCRATCH"), 32'h5555_AAAA);

    // Directory window
    $display("gob_csr_tb: directory window");
    expect_write("DIR_SEL", addr("GOB_DIR_SEL"), 32'd5);
    expect_read("DIR_SEL", addr("GOB_DIR_SEL"), 32'd5);
    expect_write("DIR_SEL beyond", addr("GOB_DIR_SEL"), DIR_LOCATES, 2'b10);
    expect_read("DIR_SEL kept", addr("GOB_DIR_SEL"), 32'd5);
    expect_write("DIR_ENTRY", addr("GOB_DIR_ENTRY"), 32'h8000_0000 | (NUM_BOOKS - 1));
    check("directory model", 64'(dir_mem[5]), 64'({1'b1, 9'(NUM_BOOKS - 1)}));
    expect_read("DIR_ENTRY", addr("GOB_DIR_ENTRY"), 32'h8000_0000 | (NUM_BOOKS - 1));
    if (NUM_BOOKS < 512) begin
      expect_write("DIR_ENTRY bad book", addr("GOB_DIR_ENTRY"), 32'h8000_0000 | NUM_BOOKS, 2'b10);
      expect_read("DIR_ENTRY kept", addr("GOB_DIR_ENTRY"), 32'h8000_0000 | (NUM_BOOKS - 1));
    end
    expect_write("DIR_ENTRY invalid", addr("GOB_DIR_ENTRY"), 32'd0);
    expect_read("DIR_ENTRY cleared", addr("GOB_DIR_ENTRY"), 32'd0);
    expect_write("DIR_ENTRY partial", addr("GOB_DIR_ENTRY"), 32'h8000_0001, 2'b10, 4'h1);

    // Book window
    $display("gob_csr_tb: book window");
    expect_write("BOOK_SEL", addr("GOB_BOOK_SEL"), 32'd3);
    expect_write("BOOK_SEL beyond", addr("GOB_BOOK_SEL"), NUM_BOOKS, 2'b10);
    expect_read("BOOK_SEL kept", addr("GOB_BOOK_SEL"), 32'd3);
    expect_write("BOOK_BASE", addr("GOB_BOOK_BASE"), 32'hFFFF_F000);
    expect_read("BOOK_BASE", addr("GOB_BOOK_BASE"), 32'hFFFF_F000);
    expect_read("BOOK_STATE live", addr("GOB_BOOK_STATE"),
                32'(ST_LIVE) | (((32'd3 + 32'd5) & 32'hF) << gob_reg("GOB_BOOK_STATE_EPOCH_SHIFT"
                )) | gob_reg("GOB_BOOK_STATE_REBUILD_STALE_MASK"));
    expect_write("BOOK_STATE read-only", addr("GOB_BOOK_STATE"), 32'd0, 2'b10);
    expect_write("BOOK_CMD no-op", addr("GOB_BOOK_CMD"), 32'd0);
    check("no stale mark", 64'(book_state.exists(3)), 64'd0);
    expect_write("BOOK_CMD stale", addr("GOB_BOOK_CMD"), gob_reg("GOB_BOOK_CMD_MARK_STALE_MASK"));
    check("stale mark", 64'(book_state[3]), 64'(ST_STALE));
    model_causes[3][3] = 1'b1;
    expect_read("BOOK_STATE stale", addr("GOB_BOOK_STATE"),
                32'(ST_STALE) | (((32'd3 + 32'd5) & 32'hF) << gob_reg("GOB_BOOK_STATE_EPOCH_SHIFT"
                )) | gob_reg("GOB_BOOK_STATE_REBUILD_STALE_MASK"));
    expect_read("BOOK_CAUSES command", addr("GOB_BOOK_CAUSES"), gob_reg(
                "GOB_BOOK_CAUSES_COMMAND_MASK"));

    // One locate per book
    $display("gob_csr_tb: one locate per book");
    map_locate("first locate", 10, 7, 1, 2'b00, 0);
    map_locate("second locate refused", 11, 7, 1, 2'b10, 0);
    check("refused entry unwritten", 64'(dir_mem.exists(11)), 64'd0);
    map_locate("same locate again", 10, 7, 1, 2'b00, 0);
    map_locate("unmap", 10, 7, 0, 2'b00, 0);
    map_locate("new locate after unmap", 11, 7, 1, 2'b00, 1);
    expect_write("BOOK_SEL 7", addr("GOB_BOOK_SEL"), 32'd7);
    expect_read("BOOK_CAUSES locate", addr("GOB_BOOK_CAUSES"), gob_reg("GOB_BOOK_CAUSES_LOCATE_MASK"
                ));
    map_locate("locate moved to a new book", 11, 8, 1, 2'b00, 0);
    map_locate("freed book takes a locate", 12, 7, 1, 2'b00, 2);
    map_locate("moved locate back refused", 11, 7, 1, 2'b10, 2);
    check("refused move kept", 64'(dir_mem[11]), 64'({1'b1, 9'd8}));
    map_locate("unmap again", 12, 7, 0, 2'b00, 2);
    map_locate("locate taken from its book", 11, 7, 1, 2'b00, 3);
    check("book 8 never marked", 64'(stale_marks.exists(8)), 64'd0);
    map_locate("book 8 takes another locate", 13, 8, 1, 2'b00, 1);
    expect_write("BOOK_SEL back", addr("GOB_BOOK_SEL"), 32'd3);

    // Counters and exceptions under random slots
    $display("gob_csr_tb: counters and exception queue, %0d cycles", TRAFFIC_CYCLES);
    run_traffic(TRAFFIC_CYCLES, 1);
    check_counters("traffic");
    check_books("traffic");

    // Read a book while its own events pass back to back
    $display("gob_csr_tb: book counters read under traffic on the same book");
    traffic_books = 1;
    shared_reads  = 0;
    expect_write("BOOK_SEL 0", addr("GOB_BOOK_SEL"), 32'd0);
    fork
      begin
        run_traffic(800, 1);
        traffic_books = COUNTED_BOOKS;
      end
      repeat (20) begin
        int unsigned low;
        int unsigned high;
        low = model_applied[0];
        bus_read(addr("GOB_BOOK_APPLIED"), data, resp);
        high = model_applied[0];
        check("read under traffic resp", 64'(resp), 64'd0);
        if (data < low || data > high) begin
          errors++;
          $error("BOOK_APPLIED under traffic read %0d, outside %0d to %0d", data, low, high);
        end
      end
      while (traffic_books == 1) begin
        @(negedge clk);
        shared_reads += dut.u_book.rd_shared;
      end
    join
    $display("gob_csr_tb: %0d reads shared the main read", shared_reads);
    if (shared_reads == 0) begin
      errors++;
      $error("no read shared the main read");
    end
    check_books("after same-book traffic");
    expect_read("STATUS nonempty", addr("GOB_STATUS"), gob_reg("GOB_STATUS_INIT_DONE_MASK"
                ) | ((model_excq.size() != 0) ? gob_reg("GOB_STATUS_EXCQ_NONEMPTY_MASK"
                ) : 0) | ((model_excq.size() == EXCQ_DEPTH) ? gob_reg("GOB_STATUS_EXCQ_FULL_MASK"
                ) : 0));
    drain_excq();

    // Interrupt
    $display("gob_csr_tb: interrupt");
    run_traffic(20, 20);
    check("irq masked", 64'(irq), 64'd0);
    expect_read("IRQ_STATUS", addr("GOB_IRQ_STATUS"), (model_excq.size() != 0) ? 32'd1 : 32'd0);
    expect_write("IRQ_MASK", addr("GOB_IRQ_MASK"), gob_reg("GOB_IRQ_EXCQ_MASK"));
    repeat (2) @(negedge clk);
    check("irq raised", 64'(irq), 64'(model_excq.size() != 0));
    drain_excq();
    repeat (2) @(negedge clk);
    check("irq after drain", 64'(irq), 64'd0);

    // Overflow and flush
    $display("gob_csr_tb: queue overflow and flush");
    run_traffic(400, 60);
    check("queue full in model", 64'(model_excq.size()), 64'(EXCQ_DEPTH));
    check_counters("overflow");
    expect_read("STATUS full", addr("GOB_STATUS"), gob_reg("GOB_STATUS_INIT_DONE_MASK") | gob_reg(
                "GOB_STATUS_EXCQ_NONEMPTY_MASK") | gob_reg("GOB_STATUS_EXCQ_FULL_MASK"));
    drain_excq();
    run_traffic(50, 60);
    expect_write("flush", addr("GOB_CTRL"), gob_reg("GOB_CTRL_EXCQ_FLUSH_MASK"));
    model_excq.delete();
    expect_read("count after flush", addr("GOB_EXCQ_COUNT"), 32'd0);
    check("irq after flush", 64'(irq), 64'd0);

    // Counter clear
    $display("gob_csr_tb: counter clear");
    expect_write("clear", addr("GOB_CTRL"), gob_reg("GOB_CTRL_CNT_CLEAR_MASK"));
    for (int index = 0; index < COUNTERS; index++) begin
      model_count[index] = 0;
    end
    model_clear_books();
    check_counters("cleared");
    check_books("cleared");
    expect_read("CTRL reads zero", addr("GOB_CTRL"), 32'd0);

    // Count during the walk of a clear, and hold a second clear until the walk ends
    $display("gob_csr_tb: traffic during the clear walk");
    run_traffic(400, 5);
    check_books("before the second clear");
    fork
      expect_write("clear under traffic", addr("GOB_CTRL"), gob_reg("GOB_CTRL_CNT_CLEAR_MASK"));
      begin
        wait (dut.cnt_clear_q);
        @(negedge clk);
        for (int index = 0; index < COUNTERS; index++) model_count[index] = 0;
        model_clear_books();
      end
    join
    run_traffic(300, 5);
    data = 32'(dut.book_walking);
    if (NUM_BOOKS > 300 && !data[0]) begin
      errors++;
      $error("the walk of the first clear ended under traffic, so the hold is not exercised");
    end
    expect_write("second clear", addr("GOB_CTRL"), gob_reg("GOB_CTRL_CNT_CLEAR_MASK"));
    for (int index = 0; index < COUNTERS; index++) model_count[index] = 0;
    model_clear_books();
    run_traffic(200, 5);
    check_counters("after two clears");
    check_books("after two clears");

    // Reset in mid-transaction
    $display("gob_csr_tb: reset during a read");
    fork
      begin
        arvalid = 1'b1;
        araddr  = addr("GOB_DIR_ENTRY");
        while (!arready) @(negedge clk);
        @(negedge clk);
        arvalid = 1'b0;
      end
    join
    init_done_all = 1'b0;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (awready || wready || arready || rvalid || bvalid) begin
        errors++;
        $error("bus active during reset");
      end
    end
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    init_done_all = 1'b1;
    expect_read("SCRATCH after reset", addr("GOB_SCRATCH"), 32'd0);
    expect_read("ID after reset", addr("GOB_ID"), gob_reg("GOB_ID_VALUE"));

    // Hold the head reads and a counter clear until the walk ends, answer the others at once
    $display("gob_csr_tb: head reads and counter clears during the init walk");
    walk_access("EXCQ_REASON in the walk", 1'b0, "GOB_EXCQ_REASON", 32'd0, 1'b1);
    walk_access("EXCQ_LOCATE in the walk", 1'b0, "GOB_EXCQ_LOCATE", 32'd0, 1'b1);
    walk_access("EXCQ_BOOK in the walk", 1'b0, "GOB_EXCQ_BOOK", 32'd0, 1'b1);
    walk_access("EXCQ_ORDER_LO in the walk", 1'b0, "GOB_EXCQ_ORDER_LO", 32'd0, 1'b1);
    walk_access("EXCQ_ORDER_HI in the walk", 1'b0, "GOB_EXCQ_ORDER_HI", 32'd0, 1'b1);
    walk_access("EXCQ_SEQ in the walk", 1'b0, "GOB_EXCQ_SEQ", 32'd0, 1'b1);
    walk_access("BOOK_APPLIED in the walk", 1'b0, "GOB_BOOK_APPLIED", 32'd0, 1'b1);
    walk_access("CNT_CLEAR in the walk", 1'b1, "GOB_CTRL", gob_reg("GOB_CTRL_CNT_CLEAR_MASK"),
                1'b1);
    walk_access("CNT_CLEAR and EXCQ_FLUSH in the walk", 1'b1, "GOB_CTRL", gob_reg(
                "GOB_CTRL_CNT_CLEAR_MASK") | gob_reg("GOB_CTRL_EXCQ_FLUSH_MASK"), 1'b1);
    walk_access("EXCQ_FLUSH in the walk", 1'b1, "GOB_CTRL", gob_reg("GOB_CTRL_EXCQ_FLUSH_MASK"),
                1'b0);
    walk_access("EXCQ_POP in the walk", 1'b1, "GOB_EXCQ_POP", 32'd1, 1'b0);
    walk_access("EXCQ_COUNT in the walk", 1'b0, "GOB_EXCQ_COUNT", 32'd0, 1'b0);
    walk_access("STATUS in the walk", 1'b0, "GOB_STATUS", 32'd0, 1'b0);
    expect_read("STATUS after the walk", addr("GOB_STATUS"), gob_reg("GOB_STATUS_INIT_DONE_MASK"));

    if (errors == 0) begin
      $display("PASS gob_csr_tb (%0d cycles)", cycle);
    end else begin
      $display("FAIL gob_csr_tb: %0d errors", errors);
      $fatal(1, "FAIL gob_csr_tb");
    end
    $finish;
  end

endmodule
