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

  int unsigned                   errors;
  int unsigned                   cycle;

  // Reference state of the units behind the bus
  gob_dir_entry_t                dir_mem      [int unsigned];
  logic            [PRICE_W-1:0] base_mem     [int unsigned];
  gob_state_e                    book_state   [int unsigned];
  logic                          dir_req_seen;

  // Reference counters and exception queue
  longint unsigned               model_count  [COUNTERS];
  logic            [      124:0] model_excq   [       $];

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
    bookctl.ack   = 1'b0;
    bookctl.state = ST_LIVE;
    bookctl.epoch = '0;
  end

  always begin
    @(negedge clk);
    if (bookctl.req && !bookctl.ack) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (bookctl.mark_stale) begin
        book_state[bookctl.book] = ST_STALE;
      end
      bookctl.state = book_state.exists(bookctl.book) ? book_state[bookctl.book] : ST_LIVE;
      bookctl.epoch = EPOCH_W'(bookctl.book + 5);
      bookctl.ack   = 1'b1;
      @(negedge clk);
      bookctl.ack = 1'b0;
    end
  end

  // Clear the slots and pulses
  task automatic quiet_pipe();
    for (int stage = 1; stage <= STAGES; stage++) begin
      pipe.s[stage] = '0;
    end
    pipe.ord_fwd_sel     = '0;
    pipe.lvl_fwd_sel     = '0;
    pipe.side_older      = '0;
    stat.stall_replace   = 1'b0;
    stat.stall_engine    = 1'b0;
    stat.stall_replay    = 1'b0;
    stat.stall_park_full = 1'b0;
    stat.stash_used      = '0;
    stat.kick            = 1'b0;
    stat.upd_sent        = 1'b0;
    stat.upd_direct      = 1'b0;
    stat.upd_conflated   = 1'b0;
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

  // Drive random slots and pulses, count them in the reference
  task automatic run_traffic(input int unsigned cycles, input int unsigned exc_percent);
    gob_slot_t   s2;
    gob_slot_t   s4;
    gob_slot_t   s6;
    gob_slot_t   s12;
    int unsigned acc_index;
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      s2 = random_slot();
      s4 = random_slot();
      s6 = random_slot();
      s12 = random_slot();
      s6.exc = ($urandom_range(0, 99) < exc_percent) ? gob_exc_e'($urandom_range(1, 8)) : EXC_NONE;
      s12.lvl_overflow = ($urandom_range(0, 99) < exc_percent);
      pipe.s[2] = s2;
      pipe.s[4] = s4;
      pipe.s[6] = s6;
      pipe.s[12] = s12;
      stat.stall_replace = ($urandom_range(0, 3) == 0);
      stat.stall_engine = ($urandom_range(0, 3) == 0);
      stat.stall_replay = ($urandom_range(0, 3) == 0);
      stat.stall_park_full = ($urandom_range(0, 3) == 0);
      stat.kick = ($urandom_range(0, 3) == 0);
      stat.upd_sent = ($urandom_range(0, 1) == 0);
      stat.upd_direct = ($urandom_range(0, 1) == 0);
      stat.upd_conflated = ($urandom_range(0, 1) == 0);

      if (s2.valid && s2.kind == SLOT_EVENT && !s2.replay) begin
        acc_index = (s2.evt.etype >= 1 && s2.evt.etype <= 7) ? s2.evt.etype : 0;
        model_count[acc_index]++;
      end
      if (s4.valid && s4.kind == SLOT_EVENT && !s4.replay) begin
        if (!s4.tracked) model_count[gob_reg("GOB_CNT_UNTRACKED")]++;
        if (s4.gap) model_count[gob_reg("GOB_CNT_SEQ_GAP")]++;
      end
      if (stat.stall_replace) model_count[gob_reg("GOB_CNT_STALL_REPLACE")]++;
      if (stat.stall_engine) model_count[gob_reg("GOB_CNT_STALL_ENGINE")]++;
      if (stat.stall_replay) model_count[gob_reg("GOB_CNT_STALL_REPLAY")]++;
      if (stat.stall_park_full) model_count[gob_reg("GOB_CNT_STALL_PARK_FULL")]++;
      if (stat.kick) model_count[gob_reg("GOB_CNT_KICK")]++;
      if (stat.upd_sent) model_count[gob_reg("GOB_CNT_UPD_SENT")]++;
      if (stat.upd_direct) model_count[gob_reg("GOB_CNT_UPD_DIRECT")]++;
      if (stat.upd_conflated) model_count[gob_reg("GOB_CNT_UPD_CONFLATED")]++;

      if (s12.valid && s12.tracked && !s12.parked && s12.lvl_overflow) begin
        model_count[gob_reg("GOB_CNT_EXC_BASE")+EXC_LEVEL_OVERFLOW]++;
        model_push(excq_entry(s12, EXC_LEVEL_OVERFLOW));
      end
      if (s6.valid && s6.tracked && !s6.parked && s6.exc != EXC_NONE) begin
        model_count[gob_reg("GOB_CNT_EXC_BASE")+s6.exc]++;
        model_push(excq_entry(s6, s6.exc));
      end
    end
    @(negedge clk);
    quiet_pipe();
    repeat (4) @(negedge clk);
  endtask

  // Every counter against the reference, LO then HI
  task automatic check_counters(input string phase);
    int unsigned index;
    bit          present;
    for (index = 0; index < COUNTERS; index++) begin
      present = (index <= gob_reg("GOB_CNT_EXCQ_DROP")) ||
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
                )));
    expect_write("BOOK_STATE read-only", addr("GOB_BOOK_STATE"), 32'd0, 2'b10);
    expect_write("BOOK_CMD no-op", addr("GOB_BOOK_CMD"), 32'd0);
    check("no stale mark", 64'(book_state.exists(3)), 64'd0);
    expect_write("BOOK_CMD stale", addr("GOB_BOOK_CMD"), gob_reg("GOB_BOOK_CMD_MARK_STALE_MASK"));
    check("stale mark", 64'(book_state[3]), 64'(ST_STALE));
    expect_read("BOOK_STATE stale", addr("GOB_BOOK_STATE"),
                32'(ST_STALE) | (((32'd3 + 32'd5) & 32'hF) << gob_reg("GOB_BOOK_STATE_EPOCH_SHIFT"
                )));

    // Counters and exceptions under random slots
    $display("gob_csr_tb: counters and exception queue, %0d cycles", TRAFFIC_CYCLES);
    run_traffic(TRAFFIC_CYCLES, 1);
    check_counters("traffic");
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
    check_counters("cleared");
    expect_read("CTRL reads zero", addr("GOB_CTRL"), 32'd0);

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

    if (errors == 0) begin
      $display("PASS gob_csr_tb (%0d cycles)", cycle);
    end else begin
      $display("FAIL gob_csr_tb: %0d errors", errors);
      $fatal(1, "FAIL gob_csr_tb");
    end
    $finish;
  end

endmodule
