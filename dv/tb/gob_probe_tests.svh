// Register accesses meeting events

class gob_probe_tests extends gob_tests;

  // Cycles in which the port took a beat of the watched book, and ADD beats of any book
  longint          watched_taken         [$];
  longint          adds_taken            [$];
  longint          ready_low             [$];
  int unsigned     watched_locate;
  bit              watching;

  // Last value of each read counter, which may only grow
  longint unsigned applied_last;
  longint unsigned adds_last;
  int              accesses;
  int              worst_read;
  int              worst_by_name[string];
  int              idle_read[string];

  function new(gob_env env);
    super.new(env);
  endfunction

  // Record every taken beat as the feed sees it, at the same edge
  task watch();
    gob_event_t taken;
    forever begin
      @(posedge env.vif.clk);
      if (!watching) continue;
      if (env.vif.s_axis_tvalid && !env.vif.s_axis_tready && env.vif.rst_n) begin
        ready_low.push_back(env.vif.cycle);
      end
      if (env.vif.s_axis_tvalid && env.vif.s_axis_tready && env.vif.rst_n) begin
        taken = env.vif.s_axis_tdata;
        if (taken.locate == watched_locate) watched_taken.push_back(env.vif.cycle);
        if (taken.etype == EV_ADD) adds_taken.push_back(env.vif.cycle);
      end
    end
  endtask

  function int unsigned taken_by(ref longint cycles[$], input longint last);
    int unsigned count;
    count = 0;
    foreach (cycles[index]) if (cycles[index] <= last) count++;
    return count;
  endfunction

  // Read that reports the cycles of its address handshake and of its data
  task timed_read(int unsigned addr, output int unsigned data, output longint address_cycle,
                  output longint data_cycle);
    longint start;
    env.csr.lock();
    env.vif.s_axil_arvalid <= 1;
    env.vif.s_axil_araddr  <= addr[AXIL_AW-1:0];
    env.vif.s_axil_rready  <= 1;
    start = env.vif.cycle;

    // Address
    do begin
      @(posedge env.vif.clk);
      if (env.vif.cycle - start > env.csr.timeout_cycles) begin
        tb_error($sformatf("probe: read of 0x%04h not taken", addr));
      end
    end while (!(env.vif.s_axil_arvalid && env.vif.s_axil_arready && env.vif.rst_n));
    address_cycle = env.vif.cycle;
    env.vif.s_axil_arvalid <= 0;

    // Data
    do begin
      @(posedge env.vif.clk);
      if (env.vif.cycle - start > env.csr.timeout_cycles) begin
        tb_error($sformatf("probe: read of 0x%04h got no data", addr));
      end
    end while (!(env.vif.s_axil_rvalid && env.vif.s_axil_rready));
    data_cycle = env.vif.cycle;
    data       = env.vif.s_axil_rdata;
    if (env.vif.s_axil_rresp != 2'b00) begin
      tb_error($sformatf("probe: read of 0x%04h answered %0d", addr, env.vif.s_axil_rresp));
    end
    env.vif.s_axil_rready <= 0;
    env.csr.busy = 0;
    if (data_cycle - address_cycle > worst_read) worst_read = data_cycle - address_cycle;
    accesses++;
  endtask

  // BOOK_APPLIED of the watched book against the beats taken around the read
  task check_applied(int unsigned book);
    int unsigned value;
    longint      address_cycle;
    longint      data_cycle;
    int unsigned low;
    int unsigned high;
    env.csr.write(reg_addr("BOOK_SEL"), book);
    timed_read(reg_addr("BOOK_APPLIED"), value, address_cycle, data_cycle);

    // An event is counted 13 cycles after it is taken, and one cycle of slack is allowed each way
    low  = taken_by(watched_taken, address_cycle - 15);
    high = taken_by(watched_taken, data_cycle - 12);
    if (value < low || value > high) begin
      tb_error($sformatf(
               "probe: BOOK_APPLIED of book %0d reads %0d between cycles %0d and %0d, expected %0d to %0d",
               book,
               value,
               address_cycle,
               data_cycle,
               low,
               high
               ));
    end
    if (value < applied_last) begin
      tb_error($sformatf("probe: BOOK_APPLIED fell from %0d to %0d", applied_last, value));
    end
    applied_last = value;
  endtask

  // CNT_ACC_ADD by its two halves, never above the ADD beats taken and never falling
  task check_add_counter();
    int              index;
    int unsigned     low;
    int unsigned     high;
    longint          data_cycle;
    longint          unused_cycle;
    longint unsigned value;
    index = gob_counter_index("ACC_ADD");
    while (env.csr.counter_busy) @(posedge env.vif.clk);
    env.csr.counter_busy = 1;
    timed_read(gob_counter_lo(index), low, unused_cycle, unused_cycle);
    timed_read(gob_counter_hi(index), high, unused_cycle, data_cycle);
    env.csr.counter_busy = 0;
    value = {high, low};
    if (value > taken_by(adds_taken, data_cycle)) begin
      tb_error($sformatf(
               "probe: CNT_ACC_ADD reads %0d by cycle %0d, with only %0d ADDs taken",
               value,
               data_cycle,
               taken_by(
                   adds_taken, data_cycle
               )
               ));
    end
    if (value < adds_last)
      tb_error($sformatf("probe: CNT_ACC_ADD fell from %0d to %0d", adds_last, value));
    adds_last = value;
  endtask

  task expect_read(string name, int unsigned expected);
    int unsigned value;
    longint      address_cycle;
    longint      data_cycle;
    timed_read(reg_addr(name), value, address_cycle, data_cycle);
    if (!worst_by_name.exists(name) || data_cycle - address_cycle > worst_by_name[name]) begin
      worst_by_name[name] = data_cycle - address_cycle;
    end

    // Input traffic may delay a RAM read by at most 18 cycles beyond its time on a quiet input
    if (idle_read.exists(name) && data_cycle - address_cycle > idle_read[name] + 18) begin
      tb_error($sformatf(
               "probe: %s read took %0d cycles from address to data at cycle %0d, %0d when quiet, with s_axis_tready low in %0d of them",
               name,
               data_cycle - address_cycle,
               data_cycle,
               idle_read[name],
               taken_by(
                   ready_low, data_cycle
               ) - taken_by(
                   ready_low, address_cycle
               )
               ));
    end
  endtask

  // One round of register accesses on the busy book and the stale book
  task access_round(int unsigned busy, int unsigned stale, int unsigned spare_locate);
    bit          refused;
    int unsigned state;

    // Map the busy book to its own locate again, which changes nothing
    env.csr.set_directory(locate_of(busy), busy, 1, refused);
    if (refused) tb_error("probe: directory refused the locate that the book already has");
    expect_read("DIR_ENTRY", reg_addr("DIR_ENTRY_VALID_MASK") | busy);

    // Give the busy book a second locate, which must be refused
    env.csr.set_directory(spare_locate, busy, 1, refused);
    if (!refused) tb_error("probe: directory gave a book a second locate under traffic");
    expect_read("DIR_ENTRY", 0);

    // Read the busy book's configuration and counter
    env.csr.write(reg_addr("BOOK_SEL"), busy);
    expect_read("BOOK_BASE", base_of(busy));
    state = 0 << reg_addr("BOOK_STATE_STATE_SHIFT");
    expect_read("BOOK_STATE", state);
    check_applied(busy);
    check_add_counter();

    // Mark the stale book again, which changes nothing
    env.csr.write(reg_addr("BOOK_SEL"), stale);
    env.csr.write(reg_addr("BOOK_CMD"), reg_addr("BOOK_CMD_MARK_STALE_MASK"));
    expect_read("BOOK_STATE", 2 << reg_addr("BOOK_STATE_STATE_SHIFT"));
  endtask

  // Valid events only, most of them on the busy book
  function gob_event_t make_valid(int unsigned busy, int unsigned other);
    int unsigned book;
    int          draw;
    book = ($urandom_range(99) < 70) ? busy : other;
    draw = $urandom_range(99);
    if (shadow.count(book) < 20 || (draw < 40 && shadow.count(book) < 200)) return make_add(book);
    if (draw < 60) return make_reduce(EV_CANCEL, book, 0);
    if (draw < 75) return make_reduce(EV_EXECUTE, book, 0);
    return make_delete(book);
  endfunction

  // Full input load on two books while register accesses run beside it
  task run_csr_meet(int events);
    int          remaining;
    int unsigned spare_locate;
    bit          running;

    books = 2;
    noise = 1;
    program_books(books);
    watched_locate = locate_of(0);
    spare_locate   = locate_of(0) + 7;
    env.mark_stale(1);

    // Time the RAM reads on a quiet input
    repeat (4) begin
      env.csr.write(reg_addr("DIR_SEL"), watched_locate);
      expect_read("DIR_ENTRY", reg_addr("DIR_ENTRY_VALID_MASK"));
      env.csr.write(reg_addr("BOOK_SEL"), 0);
      expect_read("BOOK_BASE", base_of(0));
      repeat (20) @(posedge env.vif.clk);
    end
    idle_read["DIR_ENTRY"] = worst_by_name["DIR_ENTRY"];
    idle_read["BOOK_BASE"] = worst_by_name["BOOK_BASE"];
    $display("probe: DIR_ENTRY read %0d cycles and BOOK_BASE read %0d cycles on a quiet input",
             idle_read["DIR_ENTRY"], idle_read["BOOK_BASE"]);
    env.feed.push_ready(100);
    env.latency.enforce       = 1;
    env.feed.drain_after_both = 1;
    watching                  = 1;
    fork
      watch();
    join_none

    remaining = events;
    running   = 1;
    fork
      begin
        while (remaining > 0) begin
          top_up_valid(remaining, 16);
          @(posedge env.vif.clk);
          if (remaining % 2000 == 0) begin
            $display("probe: %0d beats left, %0d updates, %0d register reads", remaining,
                     env.strategy.received, accesses);
          end
        end
        env.feed.wait_done();
        running = 0;
      end
      begin
        while (running) access_round(0, 1, spare_locate);
      end
    join
    env.quiesce();
    check_applied(0);
    if (applied_last != watched_taken.size()) begin
      tb_error($sformatf(
               "probe: BOOK_APPLIED reads %0d after the drain, %0d beats taken",
               applied_last,
               watched_taken.size()
               ));
    end
    $display("probe: %0d register reads beside %0d beats, longest read %0d cycles", accesses,
             events, worst_read);
    foreach (worst_by_name[name]) begin
      $display("probe: longest %s read %0d cycles from address to data", name, worst_by_name[name]);
    end
  endtask

  task top_up_valid(ref int remaining, input int depth);
    while (remaining > 0 && env.feed.items.size() < depth) begin
      env.feed.push_beat(make_valid(0, 1));
      remaining--;
    end
  endtask

endclass
