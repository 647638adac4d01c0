// AXI4-Lite master

class gob_csr_driver;

  virtual gob_tb_if vif;
  bit               busy;
  bit               counter_busy;

  // The last access was lost to a reset, which answers nothing
  bit               aborted;

  // Cycles of the last write's handshake, address and data both taken, and of its response
  longint           write_taken;
  longint           write_answered;
  int               timeout_cycles  = 20000;

  function new(virtual gob_tb_if vif);
    this.vif = vif;
  endfunction

  // Drive every master output idle
  function void idle();
    vif.s_axil_awvalid <= 0;
    vif.s_axil_awaddr  <= '0;
    vif.s_axil_awprot  <= '0;
    vif.s_axil_wvalid  <= 0;
    vif.s_axil_wdata   <= '0;
    vif.s_axil_wstrb   <= '0;
    vif.s_axil_bready  <= 0;
    vif.s_axil_arvalid <= 0;
    vif.s_axil_araddr  <= '0;
    vif.s_axil_arprot  <= '0;
    vif.s_axil_rready  <= 0;
    busy         = 0;
    counter_busy = 0;
  endfunction

  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  task write(int unsigned addr, int unsigned data);
    logic [1:0] response;
    write_response(addr, data, response);
    if (response != 2'b00) begin
      tb_error($sformatf("AXI4-Lite write to 0x%04h answered %0d", addr, response));
    end
  endtask

  // Write and return the response, for writes that may be refused
  task write_response(int unsigned addr, int unsigned data, output logic [1:0] response);
    bit     address_done;
    bit     data_done;
    longint start;

    lock();
    vif.s_axil_awvalid <= 1;
    vif.s_axil_awaddr  <= addr[AXIL_AW-1:0];
    vif.s_axil_wvalid  <= 1;
    vif.s_axil_wdata   <= data;
    vif.s_axil_wstrb   <= '1;
    vif.s_axil_bready  <= 1;
    address_done = 0;
    data_done    = 0;
    start        = vif.cycle;

    // Address and data in either order
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.s_axil_awvalid && vif.s_axil_awready && vif.rst_n) begin
        address_done = 1;
        vif.s_axil_awvalid <= 0;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready && vif.rst_n) begin
        data_done = 1;
        vif.s_axil_wvalid <= 0;
      end
      if (vif.cycle - start > timeout_cycles) begin
        tb_error($sformatf("AXI4-Lite write to 0x%04h not taken", addr));
      end
    end
    write_taken = vif.cycle;

    // Response
    do begin
      @(posedge vif.clk);
      if (vif.cycle - start > timeout_cycles) begin
        tb_error($sformatf("AXI4-Lite write to 0x%04h got no response", addr));
      end
    end while (!(vif.s_axil_bvalid && vif.s_axil_bready));
    write_answered = vif.cycle;
    response       = vif.s_axil_bresp;
    vif.s_axil_bready <= 0;
    busy = 0;
  endtask

  task read(int unsigned addr, output int unsigned data);
    longint start;

    lock();
    vif.s_axil_arvalid <= 1;
    vif.s_axil_araddr  <= addr[AXIL_AW-1:0];
    vif.s_axil_rready  <= 1;
    start   = vif.cycle;

    aborted = 0;

    // Address
    do begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) aborted = 1;
      if (vif.cycle - start > timeout_cycles) begin
        tb_error($sformatf("AXI4-Lite read of 0x%04h not taken", addr));
      end
    end while (!aborted && !(vif.s_axil_arvalid && vif.s_axil_arready && vif.rst_n));
    vif.s_axil_arvalid <= 0;

    // Data
    while (!aborted) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) aborted = 1;
      if (vif.cycle - start > timeout_cycles) begin
        tb_error($sformatf("AXI4-Lite read of 0x%04h got no data", addr));
      end
      if (vif.s_axil_rvalid && vif.s_axil_rready) break;
    end
    if (aborted) begin
      data = 0;
      vif.s_axil_rready <= 0;
      busy = 0;
      return;
    end
    data = vif.s_axil_rdata;
    if (vif.s_axil_rresp != 2'b00) begin
      tb_error($sformatf("AXI4-Lite read of 0x%04h answered %0d", addr, vif.s_axil_rresp));
    end
    vif.s_axil_rready <= 0;
    busy = 0;
  endtask

  // Directory entry of one locate, with DIR_SEL written first unless it already selects it
  task set_directory(int unsigned locate, int unsigned book, bit valid, output bit refused,
                     input bit selected = 0);
    int unsigned entry;
    logic [1:0] response;
    entry = (book << reg_addr("DIR_ENTRY_BOOK_SHIFT")) & reg_addr("DIR_ENTRY_BOOK_MASK");
    if (valid) entry = entry | reg_addr("DIR_ENTRY_VALID_MASK");
    if (!selected) write(reg_addr("DIR_SEL"), locate);
    write_response(reg_addr("DIR_ENTRY"), entry, response);
    refused = (response == 2'b10);
    if (response != 2'b00 && !refused) begin
      tb_error($sformatf("directory write of locate %0d answered %0d", locate, response));
    end
  endtask

  task set_base(int unsigned book, int unsigned price);
    write(reg_addr("BOOK_SEL"), book);
    write(reg_addr("BOOK_BASE"), price);
  endtask

  task mark_stale(int unsigned book);
    write(reg_addr("BOOK_SEL"), book);
    write(reg_addr("BOOK_CMD"), reg_addr("BOOK_CMD_MARK_STALE_MASK"));
  endtask

  // 64-bit counter, low word first to latch the high word
  task read_counter(string name, output longint unsigned value);
    int          index;
    int unsigned low;
    int unsigned high;
    index = gob_counter_index(name);
    if (index < 0) tb_finish_fail({"counter not in the header: ", name});

    // Keep the two halves together when several processes read counters
    while (counter_busy) @(posedge vif.clk);
    counter_busy = 1;
    read(gob_counter_lo(index), low);
    read(gob_counter_hi(index), high);
    counter_busy = 0;
    value = {high, low};
  endtask

  // Head of the exception queue, then pop it
  task pop_exception(output gob_model_exc_t entry);
    int unsigned word;
    int unsigned low;
    read(reg_addr("EXCQ_REASON"), word);
    entry.reason = gob_exc_e'(word & reg_addr("EXCQ_REASON_MASK"));
    read(reg_addr("EXCQ_LOCATE"), word);
    entry.locate = word & reg_addr("EXCQ_LOCATE_MASK");
    read(reg_addr("EXCQ_BOOK"), word);
    entry.book = word & reg_addr("EXCQ_BOOK_MASK");
    read(reg_addr("EXCQ_ORDER_LO"), low);
    read(reg_addr("EXCQ_ORDER_HI"), word);
    entry.order_id = {word, low};
    read(reg_addr("EXCQ_SEQ"), word);
    entry.seq   = word;
    entry.index = -1;
    write(reg_addr("EXCQ_POP"), reg_addr("EXCQ_POP_MASK"));
  endtask

  task exception_count(output int unsigned count);
    read(reg_addr("EXCQ_COUNT"), count);
    count = count & reg_addr("EXCQ_COUNT_MASK");
  endtask

endclass
