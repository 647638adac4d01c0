// Control registers, counters and exception queue

module gob_csr
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done_all,

                 input  logic                 s_axil_awvalid,
                 output logic                 s_axil_awready,
                 input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    // Protection bits are accepted and ignored, every access is treated alike
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input  logic [          2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
                 input  logic                 s_axil_wvalid,
                 output logic                 s_axil_wready,
                 input  logic [  AXIL_DW-1:0] s_axil_wdata,
                 input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
                 output logic                 s_axil_bvalid,
                 input  logic                 s_axil_bready,
                 output logic [          1:0] s_axil_bresp,
                 input  logic                 s_axil_arvalid,
                 output logic                 s_axil_arready,
                 input  logic [  AXIL_AW-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input  logic [          2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
                 output logic                 s_axil_rvalid,
                 input  logic                 s_axil_rready,
                 output logic [  AXIL_DW-1:0] s_axil_rdata,
                 output logic [          1:0] s_axil_rresp,

    output logic irq,

           gob_pipe_if.unit   pipe,
           gob_cfg_if.csr     cfg,
           gob_bookctl_if.csr bookctl,
           gob_stat_if.csr    stat,
           gob_book_if.reader book,
           gob_view_if.reader view,
           gob_bookst_if.csr  bookst,
    output logic              init_done
);

  localparam int unsigned STRB_W = AXIL_DW / 8;
  localparam int unsigned CNT_IDX_W = 6;
  localparam int unsigned EXCQ_CW = $clog2(EXCQ_DEPTH + 1);

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register addresses, as in the register header
  localparam logic [AXIL_AW-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_AW-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [AXIL_AW-1:0] ADDR_SCRATCH = 16'h0008;
  localparam logic [AXIL_AW-1:0] ADDR_CTRL = 16'h000C;
  localparam logic [AXIL_AW-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [AXIL_AW-1:0] ADDR_STASH_USED = 16'h0014;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_MASK = 16'h0024;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD_BOOKS = 16'h0030;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD_WIN_TICKS = 16'h0034;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD_LOCATES = 16'h0038;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD_ORDERS = 16'h003C;
  localparam logic [AXIL_AW-1:0] ADDR_DIR_SEL = 16'h0040;
  localparam logic [AXIL_AW-1:0] ADDR_DIR_ENTRY = 16'h0044;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_SEL = 16'h0050;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_BASE = 16'h0054;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_STATE = 16'h0058;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_CMD = 16'h005C;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_APPLIED = 16'h0060;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_REJECTED = 16'h0064;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_UPDATES = 16'h0068;
  localparam logic [AXIL_AW-1:0] ADDR_BOOK_CAUSES = 16'h006C;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_COUNT = 16'h0080;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_POP = 16'h0084;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_REASON = 16'h0088;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_LOCATE = 16'h008C;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_BOOK = 16'h0090;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_ORDER_LO = 16'h0094;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_ORDER_HI = 16'h0098;
  localparam logic [AXIL_AW-1:0] ADDR_EXCQ_SEQ = 16'h009C;
  localparam logic [AXIL_AW-1:0] ADDR_RC_SLIDE_MAX = 16'h00A0;
  localparam logic [AXIL_AW-1:0] ADDR_RC_JUMP_MAX = 16'h00A4;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_BASE = 16'h0100;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_END = 16'h0300;

  // Field positions
  localparam int unsigned CTRL_CNT_CLEAR = 0;
  localparam int unsigned CTRL_EXCQ_FLUSH = 1;
  localparam int unsigned DIR_ENTRY_VALID = 31;
  localparam int unsigned BOOK_STATE_REBUILD_STALE = 4;
  localparam int unsigned BOOK_STATE_EPOCH = 8;

  // Register decode codes
  localparam logic [5:0] REG_NONE = 6'd0;
  localparam logic [5:0] REG_ID = 6'd1;
  localparam logic [5:0] REG_VERSION = 6'd2;
  localparam logic [5:0] REG_SCRATCH = 6'd3;
  localparam logic [5:0] REG_CTRL = 6'd4;
  localparam logic [5:0] REG_STATUS = 6'd5;
  localparam logic [5:0] REG_STASH_USED = 6'd6;
  localparam logic [5:0] REG_IRQ_STATUS = 6'd7;
  localparam logic [5:0] REG_IRQ_MASK = 6'd8;
  localparam logic [5:0] REG_BUILD_BOOKS = 6'd9;
  localparam logic [5:0] REG_BUILD_WIN_TICKS = 6'd10;
  localparam logic [5:0] REG_BUILD_LOCATES = 6'd11;
  localparam logic [5:0] REG_BUILD_ORDERS = 6'd12;
  localparam logic [5:0] REG_DIR_SEL = 6'd13;
  localparam logic [5:0] REG_DIR_ENTRY = 6'd14;
  localparam logic [5:0] REG_BOOK_SEL = 6'd15;
  localparam logic [5:0] REG_BOOK_BASE = 6'd16;
  localparam logic [5:0] REG_BOOK_STATE = 6'd17;
  localparam logic [5:0] REG_BOOK_CMD = 6'd18;
  localparam logic [5:0] REG_EXCQ_COUNT = 6'd19;
  localparam logic [5:0] REG_EXCQ_POP = 6'd20;
  localparam logic [5:0] REG_EXCQ_REASON = 6'd21;
  localparam logic [5:0] REG_EXCQ_LOCATE = 6'd22;
  localparam logic [5:0] REG_EXCQ_BOOK = 6'd23;
  localparam logic [5:0] REG_EXCQ_ORDER_LO = 6'd24;
  localparam logic [5:0] REG_EXCQ_ORDER_HI = 6'd25;
  localparam logic [5:0] REG_EXCQ_SEQ = 6'd26;
  localparam logic [5:0] REG_COUNTER = 6'd27;
  localparam logic [5:0] REG_BOOK_APPLIED = 6'd28;
  localparam logic [5:0] REG_BOOK_REJECTED = 6'd29;
  localparam logic [5:0] REG_BOOK_UPDATES = 6'd30;
  localparam logic [5:0] REG_BOOK_CAUSES = 6'd31;
  localparam logic [5:0] REG_RC_SLIDE_MAX = 6'd32;
  localparam logic [5:0] REG_RC_JUMP_MAX = 6'd33;

  typedef enum logic [2:0] {
    CSR_IDLE,
    CSR_DECODE,
    CSR_REMOTE,
    CSR_HEAD,
    CSR_RRESP,
    CSR_BRESP
  } gob_csr_state_e;

  // Bus holding registers
  logic                            aw_full_q;
  logic                            rc_stale;
  logic           [   AXIL_AW-1:0] aw_addr_q;
  logic                            w_full_q;
  logic           [   AXIL_DW-1:0] w_data_q;
  logic           [    STRB_W-1:0] w_strb_q;
  logic                            ar_full_q;
  logic           [   AXIL_AW-1:0] ar_addr_q;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            ar_fire;
  logic                            b_done;
  logic                            r_done;

  // Transaction in progress
  gob_csr_state_e                  state_q;
  logic                            last_write_q;
  logic                            start_write;
  logic                            start_read;
  logic                            op_write_q;
  logic           [   AXIL_AW-1:0] op_addr_q;
  logic           [   AXIL_DW-1:0] op_data_q;
  logic                            op_whole_q;
  logic           [           1:0] resp_q;
  logic           [   AXIL_DW-1:0] rdata_q;
  logic           [           5:0] reg_sel;
  logic           [   AXIL_AW-1:0] word_addr;
  logic                            remote_ready;
  logic                            remote_ack;
  logic           [   AXIL_DW-1:0] remote_rdata;
  logic                            req_q;
  logic           [           1:0] head_step_q;
  logic           [   AXIL_DW-1:0] head_rdata;
  logic           [   AXIL_DW-1:0] local_rdata;
  logic                            book_reg;

  // Registers
  logic           [   AXIL_DW-1:0] scratch_q;
  logic                            irq_mask_q;
  logic           [  LOCATE_W-1:0] dir_sel_q;
  logic           [    BOOK_W-1:0] book_sel_q;
  logic                            cnt_clear_q;
  logic                            excq_flush_q;
  logic                            excq_pop_q;
  logic                            irq_q;
  logic                            init_done_q;

  // Counters and exception queue
  logic                            exc_s6;
  logic                            overflow_s12;
  logic                            far_full_s12;
  logic           [          15:0] slide_max;
  logic           [          15:0] jump_max;
  logic           [           1:0] excq_drop;
  logic           [   EXCQ_CW-1:0] excq_count;
  logic                            excq_nonempty;
  logic                            excq_full;
  logic                            head_re;
  gob_exc_e                        head_reason;
  logic           [  LOCATE_W-1:0] head_locate;
  logic           [           8:0] head_book;
  logic           [ORDER_ID_W-1:0] head_order_id;
  logic           [     SEQ_W-1:0] head_seq;
  logic           [ CNT_IDX_W-1:0] cnt_index;
  logic                            cnt_hi;
  logic                            cnt_latch;
  logic                            cnt_mapped;
  logic           [   AXIL_DW-1:0] cnt_rdata;

  // Directory writes and per-book counters
  logic                            dir_req;
  logic                            dir_ack;
  logic                            dir_refused;
  gob_dir_entry_t                  dir_rdata;
  logic                            dir_stale_req;
  logic           [    BOOK_W-1:0] dir_stale_book;
  logic                            dir_init_done;
  logic                            book_walking;
  logic                            book_rd_req;
  logic                            book_rd_ack;
  logic           [          31:0] book_applied;
  logic           [          31:0] book_rejected;
  logic           [          31:0] book_updates;
  logic           [           5:0] book_causes;
  logic                            book_init_done;

  // Accept channels only out of reset, each into its own holding register
  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_done = s_axil_bvalid && s_axil_bready;
  assign r_done = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      ar_full_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
      end else if (b_done) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
      end else if (b_done) begin
        w_full_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_full_q <= 1'b1;
      end else if (r_done) begin
        ar_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // Alternate between a waiting write and a waiting read
  assign start_write = (state_q == CSR_IDLE) && aw_full_q && w_full_q
                    && (!ar_full_q || !last_write_q);
  assign start_read = (state_q == CSR_IDLE) && ar_full_q && !start_write;

  // Decode the register
  assign word_addr = {op_addr_q[AXIL_AW-1:2], 2'b00};
  assign cnt_index = CNT_IDX_W'((op_addr_q - ADDR_CNT_BASE) >> 3);
  assign cnt_hi = op_addr_q[2];

  always_comb begin
    case (word_addr)
      ADDR_ID:              reg_sel = REG_ID;
      ADDR_VERSION:         reg_sel = REG_VERSION;
      ADDR_SCRATCH:         reg_sel = REG_SCRATCH;
      ADDR_CTRL:            reg_sel = REG_CTRL;
      ADDR_STATUS:          reg_sel = REG_STATUS;
      ADDR_STASH_USED:      reg_sel = REG_STASH_USED;
      ADDR_IRQ_STATUS:      reg_sel = REG_IRQ_STATUS;
      ADDR_IRQ_MASK:        reg_sel = REG_IRQ_MASK;
      ADDR_BUILD_BOOKS:     reg_sel = REG_BUILD_BOOKS;
      ADDR_BUILD_WIN_TICKS: reg_sel = REG_BUILD_WIN_TICKS;
      ADDR_BUILD_LOCATES:   reg_sel = REG_BUILD_LOCATES;
      ADDR_BUILD_ORDERS:    reg_sel = REG_BUILD_ORDERS;
      ADDR_DIR_SEL:         reg_sel = REG_DIR_SEL;
      ADDR_DIR_ENTRY:       reg_sel = REG_DIR_ENTRY;
      ADDR_BOOK_SEL:        reg_sel = REG_BOOK_SEL;
      ADDR_BOOK_BASE:       reg_sel = REG_BOOK_BASE;
      ADDR_BOOK_STATE:      reg_sel = REG_BOOK_STATE;
      ADDR_BOOK_CMD:        reg_sel = REG_BOOK_CMD;
      ADDR_BOOK_APPLIED:    reg_sel = REG_BOOK_APPLIED;
      ADDR_BOOK_REJECTED:   reg_sel = REG_BOOK_REJECTED;
      ADDR_BOOK_UPDATES:    reg_sel = REG_BOOK_UPDATES;
      ADDR_BOOK_CAUSES:     reg_sel = REG_BOOK_CAUSES;
      ADDR_RC_SLIDE_MAX:    reg_sel = REG_RC_SLIDE_MAX;
      ADDR_RC_JUMP_MAX:     reg_sel = REG_RC_JUMP_MAX;
      ADDR_EXCQ_COUNT:      reg_sel = REG_EXCQ_COUNT;
      ADDR_EXCQ_POP:        reg_sel = REG_EXCQ_POP;
      ADDR_EXCQ_REASON:     reg_sel = REG_EXCQ_REASON;
      ADDR_EXCQ_LOCATE:     reg_sel = REG_EXCQ_LOCATE;
      ADDR_EXCQ_BOOK:       reg_sel = REG_EXCQ_BOOK;
      ADDR_EXCQ_ORDER_LO:   reg_sel = REG_EXCQ_ORDER_LO;
      ADDR_EXCQ_ORDER_HI:   reg_sel = REG_EXCQ_ORDER_HI;
      ADDR_EXCQ_SEQ:        reg_sel = REG_EXCQ_SEQ;
      default: begin
        if ((op_addr_q >= ADDR_CNT_BASE) && (op_addr_q < ADDR_CNT_END) && cnt_mapped) begin
          reg_sel = REG_COUNTER;
        end else begin
          reg_sel = REG_NONE;
        end
      end
    endcase
  end

  // Read local registers
  always_comb begin
    local_rdata = '0;
    case (reg_sel)
      REG_ID:              local_rdata = GOB_ID;
      REG_VERSION:         local_rdata = GOB_VERSION;
      REG_SCRATCH:         local_rdata = scratch_q;
      REG_STATUS:          local_rdata = {29'd0, excq_full, excq_nonempty, init_done_all};
      REG_STASH_USED:      local_rdata = AXIL_DW'(stat.stash_used);
      REG_IRQ_STATUS:      local_rdata = {31'd0, excq_nonempty};
      REG_IRQ_MASK:        local_rdata = {31'd0, irq_mask_q};
      REG_BUILD_BOOKS:     local_rdata = NUM_BOOKS;
      REG_BUILD_WIN_TICKS: local_rdata = WIN_TICKS;
      REG_BUILD_LOCATES:   local_rdata = DIR_LOCATES;
      REG_BUILD_ORDERS:    local_rdata = ORD_ENTRIES;
      REG_DIR_SEL:         local_rdata = AXIL_DW'(dir_sel_q);
      REG_BOOK_SEL:        local_rdata = AXIL_DW'(book_sel_q);
      REG_EXCQ_COUNT:      local_rdata = AXIL_DW'(excq_count);
      REG_COUNTER:         local_rdata = cnt_rdata;
      REG_RC_SLIDE_MAX:    local_rdata = AXIL_DW'(slide_max);
      REG_RC_JUMP_MAX:     local_rdata = AXIL_DW'(jump_max);
      default:             local_rdata = '0;
    endcase
  end

  // Read the head entry field
  always_comb begin
    case (reg_sel)
      REG_EXCQ_REASON:   head_rdata = AXIL_DW'(head_reason);
      REG_EXCQ_LOCATE:   head_rdata = AXIL_DW'(head_locate);
      REG_EXCQ_BOOK:     head_rdata = AXIL_DW'(head_book);
      REG_EXCQ_ORDER_LO: head_rdata = head_order_id[31:0];
      REG_EXCQ_ORDER_HI: head_rdata = head_order_id[63:32];
      REG_EXCQ_SEQ:      head_rdata = head_seq;
      default:           head_rdata = '0;
    endcase
  end

  // Request the other units, held until acknowledged
  assign book_reg = (reg_sel == REG_BOOK_APPLIED) || (reg_sel == REG_BOOK_REJECTED)
                 || (reg_sel == REG_BOOK_UPDATES) || (reg_sel == REG_BOOK_CAUSES);
  assign remote_ready = (reg_sel == REG_BOOK_STATE) || (reg_sel == REG_BOOK_CMD) || init_done_all;

  assign dir_req = req_q && (reg_sel == REG_DIR_ENTRY);
  assign cfg.dir_locate = dir_sel_q;
  assign cfg.dir_wdata.valid = op_data_q[DIR_ENTRY_VALID];
  assign cfg.dir_wdata.book = op_data_q[8:0];

  assign cfg.base_req = req_q && (reg_sel == REG_BOOK_BASE);
  assign cfg.base_we = op_write_q;
  assign cfg.base_book = book_sel_q;
  assign cfg.base_wdata = op_data_q;

  assign book_rd_req = req_q && book_reg;

  // A directory write marks its book stale through the same port as the stale command
  assign bookctl.req = (req_q && ((reg_sel == REG_BOOK_STATE) || (reg_sel == REG_BOOK_CMD)))
                    || dir_stale_req;
  assign bookctl.mark_stale = op_write_q || dir_stale_req;
  assign bookctl.book = dir_stale_req ? dir_stale_book : book_sel_q;

  always_comb begin
    case (reg_sel)
      REG_DIR_ENTRY: begin
        remote_ack = dir_ack;
        remote_rdata = AXIL_DW'(dir_rdata.book);
        remote_rdata[DIR_ENTRY_VALID] = dir_rdata.valid;
      end
      REG_BOOK_BASE: begin
        remote_ack   = cfg.base_ack;
        remote_rdata = cfg.base_rdata;
      end
      REG_BOOK_APPLIED: begin
        remote_ack   = book_rd_ack;
        remote_rdata = book_applied;
      end
      REG_BOOK_REJECTED: begin
        remote_ack   = book_rd_ack;
        remote_rdata = book_rejected;
      end
      REG_BOOK_UPDATES: begin
        remote_ack   = book_rd_ack;
        remote_rdata = book_updates;
      end
      REG_BOOK_CAUSES: begin
        remote_ack   = book_rd_ack;
        remote_rdata = AXIL_DW'(book_causes);
      end
      default: begin
        remote_ack = bookctl.ack;
        remote_rdata = AXIL_DW'(bookctl.state);
        remote_rdata[BOOK_STATE_REBUILD_STALE] = bookctl.rebuild_stale;
        remote_rdata[BOOK_STATE_EPOCH+:EPOCH_W] = bookctl.epoch;
      end
    endcase
  end

  gob_csr_dir u_dir (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (dir_req),
      .we        (op_write_q),
      .locate    (dir_sel_q),
      .wdata     (cfg.dir_wdata),
      .ack       (dir_ack),
      .refused   (dir_refused),
      .rdata     (dir_rdata),
      .dir_req   (cfg.dir_req),
      .dir_we    (cfg.dir_we),
      .dir_rdata (cfg.dir_rdata),
      .dir_ack   (cfg.dir_ack),
      .stale_req (dir_stale_req),
      .stale_book(dir_stale_book),
      .stale_ack (dir_stale_req && bookctl.ack),
      .init_done (dir_init_done)
  );

  gob_csr_book #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_book (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .view        (view),
      .bookst      (bookst),
      .cmd_stale   (bookctl.ack && bookctl.mark_stale && !dir_stale_req),
      .locate_stale(bookctl.ack && dir_stale_req),
      .ctl_book    (bookctl.book),
      .clear       (cnt_clear_q),
      .walking     (book_walking),
      .rd_req      (book_rd_req),
      .rd_book     (book_sel_q),
      .rd_ack      (book_rd_ack),
      .rd_applied  (book_applied),
      .rd_rejected (book_rejected),
      .rd_updates  (book_updates),
      .rd_causes   (book_causes),
      .init_done   (book_init_done)
  );

  // Read the queue head
  assign head_re = (state_q == CSR_HEAD) && (head_step_q == 2'd0);

  // Step the transaction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= CSR_IDLE;
      last_write_q <= 1'b0;
      req_q        <= 1'b0;
      head_step_q  <= '0;
      resp_q       <= RESP_OKAY;
      rdata_q      <= '0;
      op_write_q   <= 1'b0;
      op_addr_q    <= '0;
      op_data_q    <= '0;
      op_whole_q   <= 1'b0;
      scratch_q    <= '0;
      irq_mask_q   <= 1'b0;
      dir_sel_q    <= '0;
      book_sel_q   <= '0;
      cnt_clear_q  <= 1'b0;
      excq_flush_q <= 1'b0;
      excq_pop_q   <= 1'b0;
    end else begin
      cnt_clear_q  <= 1'b0;
      excq_flush_q <= 1'b0;
      excq_pop_q   <= 1'b0;

      case (state_q)
        CSR_IDLE: begin
          if (start_write) begin
            op_write_q   <= 1'b1;
            op_addr_q    <= aw_addr_q;
            op_data_q    <= w_data_q;
            op_whole_q   <= (w_strb_q == '1);
            last_write_q <= 1'b1;
            state_q      <= CSR_DECODE;
          end else if (start_read) begin
            op_write_q   <= 1'b0;
            op_addr_q    <= ar_addr_q;
            op_whole_q   <= 1'b1;
            last_write_q <= 1'b0;
            state_q      <= CSR_DECODE;
          end
        end

        CSR_DECODE: begin
          resp_q  <= RESP_OKAY;
          rdata_q <= '0;
          if (!op_write_q) begin
            case (reg_sel)
              REG_NONE: begin
                resp_q  <= RESP_SLVERR;
                state_q <= CSR_RRESP;
              end
              REG_DIR_ENTRY, REG_BOOK_BASE, REG_BOOK_STATE, REG_BOOK_APPLIED, REG_BOOK_REJECTED,
              REG_BOOK_UPDATES, REG_BOOK_CAUSES: begin
                state_q <= CSR_REMOTE;
              end
              // Hold a head read until the walk has ended, also for the empty queue
              REG_EXCQ_REASON, REG_EXCQ_LOCATE, REG_EXCQ_BOOK,
              REG_EXCQ_ORDER_LO, REG_EXCQ_ORDER_HI, REG_EXCQ_SEQ: begin
                if (init_done_all) begin
                  state_q <= excq_nonempty ? CSR_HEAD : CSR_RRESP;
                end
              end
              default: begin
                rdata_q <= local_rdata;
                state_q <= CSR_RRESP;
              end
            endcase
          end else begin
            state_q <= CSR_BRESP;
            if (!op_whole_q) begin
              resp_q <= RESP_SLVERR;
            end else begin
              case (reg_sel)
                REG_SCRATCH: begin
                  scratch_q <= op_data_q;
                end
                REG_IRQ_MASK: begin
                  irq_mask_q <= op_data_q[0];
                end
                // Hold a counter clear until the initialization walk and the walk of the
                // previous clear have ended
                REG_CTRL: begin
                  if (op_data_q[CTRL_CNT_CLEAR] && (book_walking || !init_done_all)) begin
                    state_q <= CSR_DECODE;
                  end else begin
                    cnt_clear_q  <= op_data_q[CTRL_CNT_CLEAR];
                    excq_flush_q <= op_data_q[CTRL_EXCQ_FLUSH];
                  end
                end
                REG_DIR_SEL: begin
                  if (op_data_q < DIR_LOCATES) begin
                    dir_sel_q <= op_data_q[LOCATE_W-1:0];
                  end else begin
                    resp_q <= RESP_SLVERR;
                  end
                end
                REG_BOOK_SEL: begin
                  if (op_data_q < NUM_BOOKS) begin
                    book_sel_q <= op_data_q[BOOK_W-1:0];
                  end else begin
                    resp_q <= RESP_SLVERR;
                  end
                end
                REG_DIR_ENTRY: begin
                  if (op_data_q[DIR_ENTRY_VALID] && (32'(op_data_q[8:0]) >= NUM_BOOKS)) begin
                    resp_q <= RESP_SLVERR;
                  end else begin
                    state_q <= CSR_REMOTE;
                  end
                end
                REG_BOOK_BASE: begin
                  state_q <= CSR_REMOTE;
                end
                REG_BOOK_CMD: begin
                  if (op_data_q[0]) begin
                    state_q <= CSR_REMOTE;
                  end
                end
                REG_EXCQ_POP: begin
                  excq_pop_q <= op_data_q[0];
                end
                default: begin
                  resp_q <= RESP_SLVERR;
                end
              endcase
            end
          end
        end

        CSR_REMOTE: begin
          if (req_q && remote_ack) begin
            req_q   <= 1'b0;
            rdata_q <= op_write_q ? '0 : remote_rdata;
            state_q <= op_write_q ? CSR_BRESP : CSR_RRESP;
            if (reg_sel == REG_DIR_ENTRY && dir_refused) begin
              resp_q <= RESP_SLVERR;
            end
          end else if (remote_ready) begin
            req_q <= 1'b1;
          end
        end

        CSR_HEAD: begin
          if (head_step_q == 2'd2) begin
            head_step_q <= '0;
            rdata_q     <= head_rdata;
            state_q     <= CSR_RRESP;
          end else begin
            head_step_q <= head_step_q + 1'b1;
          end
        end

        CSR_RRESP: begin
          if (r_done) begin
            state_q <= CSR_IDLE;
          end
        end

        CSR_BRESP: begin
          if (b_done) begin
            state_q <= CSR_IDLE;
          end
        end

        default: state_q <= CSR_IDLE;
      endcase
    end
  end

  assign cnt_latch = (state_q == CSR_DECODE) && !op_write_q && (reg_sel == REG_COUNTER) && !cnt_hi;

  // Drive the responses
  assign s_axil_bvalid = (state_q == CSR_BRESP);
  assign s_axil_bresp = resp_q;
  assign s_axil_rvalid = (state_q == CSR_RRESP);
  assign s_axil_rresp = resp_q;
  assign s_axil_rdata = rdata_q;

  // Pick the slots that raise an exception
  assign exc_s6       = pipe.s[6].valid && pipe.s[6].tracked && !pipe.s[6].parked
                     && (pipe.s[6].exc != EXC_NONE);
  assign overflow_s12 = pipe.s[12].valid && pipe.s[12].tracked && !pipe.s[12].parked
                     && pipe.s[12].lvl_overflow;
  assign far_full_s12 = pipe.s[12].valid && pipe.s[12].tracked && !pipe.s[12].parked
                     && pipe.s[12].far_full;

  // Count engine drops where the recentering engines are built
  if (FAR_LEVELS) begin : g_rc_stale
    assign rc_stale = bookst.rc_stale;
  end else begin : g_no_rc_stale
    assign rc_stale = 1'b0;
  end

  gob_csr_count #(
      .INDEX_W   (CNT_IDX_W),
      .FAR_LEVELS(FAR_LEVELS)
  ) u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .stat        (stat),
      .gap_s3      (book.gap),
      .exc_s6      (exc_s6),
      .overflow_s12(overflow_s12),
      .far_full_s12(far_full_s12),
      .rc_stale    (rc_stale),
      .excq_drop   (excq_drop),
      .clear       (cnt_clear_q),
      .rd_index    (cnt_index),
      .rd_hi       (cnt_hi),
      .rd_latch    (cnt_latch),
      .rd_mapped   (cnt_mapped),
      .rd_data     (cnt_rdata),
      .slide_max   (slide_max),
      .jump_max    (jump_max)
  );

  gob_csr_excq u_excq (
      .clk          (clk),
      .rst_n        (rst_n),
      .pipe         (pipe),
      .exc_s6       (exc_s6),
      .late_s12     (overflow_s12 || far_full_s12),
      .late_reason  (overflow_s12 ? EXC_LEVEL_OVERFLOW : EXC_FAR_FULL),
      .drop         (excq_drop),
      .pop          (excq_pop_q),
      .flush        (excq_flush_q),
      .count        (excq_count),
      .head_re      (head_re),
      .head_reason  (head_reason),
      .head_locate  (head_locate),
      .head_book    (head_book),
      .head_order_id(head_order_id),
      .head_seq     (head_seq)
  );

  assign excq_nonempty = (excq_count != '0);
  assign excq_full     = (32'(excq_count) == EXCQ_DEPTH);

  // Raise the interrupt and init done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q       <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      irq_q       <= irq_mask_q && excq_nonempty;
      init_done_q <= dir_init_done && book_init_done;
    end
  end

  assign irq       = irq_q;
  assign init_done = init_done_q;

endmodule
