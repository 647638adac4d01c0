// Exception queue

module gob_csr_excq
  import gob_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(EXCQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

           gob_pipe_if.unit       pipe,
    input  logic                  exc_s6,
    input  logic                  late_s12,
    input  gob_exc_e              late_reason,
    output logic            [1:0] drop,

    input  logic               pop,
    input  logic               flush,
    output logic [COUNT_W-1:0] count,

    input  logic                      head_re,
    output gob_exc_e                  head_reason,
    output logic     [  LOCATE_W-1:0] head_locate,
    output logic     [           8:0] head_book,
    output logic     [ORDER_ID_W-1:0] head_order_id,
    output logic     [     SEQ_W-1:0] head_seq
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = EXCQ_DEPTH / BANKS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = $clog2(EXCQ_DEPTH) + 1;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [ORDER_ID_W-1:0] order_id;
    logic [8:0]            book;
    logic [LOCATE_W-1:0]   locate;
    gob_exc_e              reason;
  } gob_excq_entry_t;

  localparam int unsigned ENTRY_W = $bits(gob_excq_entry_t);

  logic            [  PTR_W-1:0] wr_ptr_q;
  logic            [  PTR_W-1:0] rd_ptr_q;
  logic            [BANK_AW-1:0] second_row;

  gob_excq_entry_t               entry_s6;
  gob_excq_entry_t               entry_s12;
  gob_excq_entry_t               first;
  logic                          first_valid;
  logic                          second_valid;
  logic                          take_first;
  logic                          take_second;

  logic                          bank_we        [BANKS];
  logic            [BANK_AW-1:0] bank_waddr     [BANKS];
  gob_excq_entry_t               bank_wdata     [BANKS];
  logic            [ENTRY_W-1:0] bank_rdata     [BANKS];
  (* unused *)logic                          unused_gnt2    [BANKS];
  (* unused *)logic            [ENTRY_W-1:0] unused_rdata2  [BANKS];
  logic                          head_bank_s1_q;
  logic                          head_bank_s2_q;
  gob_excq_entry_t               head;

  logic                          pend_we_q      [BANKS];
  logic            [BANK_AW-1:0] pend_row_q     [BANKS];
  gob_excq_entry_t               pend_data_q    [BANKS];
  logic                          head_hit;
  logic                          fwd_s1_q;
  logic                          fwd_s2_q;
  gob_excq_entry_t               fwd_data_s1_q;
  gob_excq_entry_t               fwd_data_s2_q;

  // Build entries from the slots
  always_comb begin
    entry_s6                   = '0;
    entry_s6.seq               = pipe.s[6].evt.seq;
    entry_s6.order_id          = pipe.s[6].evt.order_id;
    entry_s6.book[BOOK_W-1:0]  = pipe.s[6].book;
    entry_s6.locate            = pipe.s[6].evt.locate;
    entry_s6.reason            = pipe.s[6].exc;

    entry_s12                  = '0;
    entry_s12.seq              = pipe.s[12].evt.seq;
    entry_s12.order_id         = pipe.s[12].evt.order_id;
    entry_s12.book[BOOK_W-1:0] = pipe.s[12].book;
    entry_s12.locate           = pipe.s[12].evt.locate;
    entry_s12.reason           = late_reason;
  end

  // Queue the S12 entry ahead of the S6 one
  assign count        = wr_ptr_q - rd_ptr_q;
  assign first_valid  = late_s12 || exc_s6;
  assign second_valid = late_s12 && exc_s6;
  assign first        = late_s12 ? entry_s12 : entry_s6;
  assign take_first   = first_valid && (32'(count) < EXCQ_DEPTH);
  assign take_second  = second_valid && (32'(count) + 32'd1 < EXCQ_DEPTH);
  assign drop         = 2'(first_valid && !take_first) + 2'(second_valid && !take_second);
  assign second_row   = wr_ptr_q[BANK_AW:1] + BANK_AW'(wr_ptr_q[0]);

  // Steer the two entries to alternate banks
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (wr_ptr_q[0] == 1'(bank)) begin
        bank_we[bank]    = take_first;
        bank_waddr[bank] = wr_ptr_q[BANK_AW:1];
        bank_wdata[bank] = first;
      end else begin
        bank_we[bank]    = take_second;
        bank_waddr[bank] = second_row;
        bank_wdata[bank] = entry_s6;
      end
    end
  end

  // Move the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(take_first) + PTR_W'(take_second);
      if (flush) begin
        rd_ptr_q <= wr_ptr_q;
      end else if (pop && (count != '0)) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Hold each bank write for a cycle, so the late exception decode reaches only these registers
  // and not the write enables of every entry
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (!rst_n) begin
        pend_we_q[bank] <= 1'b0;
      end else begin
        pend_we_q[bank] <= bank_we[bank];
      end
      pend_row_q[bank]  <= bank_waddr[bank];
      pend_data_q[bank] <= bank_wdata[bank];
    end
  end

  // Forward a held write to a head read of its row, which the bank does not show yet
  assign head_hit = pend_we_q[rd_ptr_q[0]] && (pend_row_q[rd_ptr_q[0]] == rd_ptr_q[BANK_AW:1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_s1_q <= 1'b0;
      fwd_s2_q <= 1'b0;
    end else begin
      if (head_re) begin
        fwd_s1_q <= head_hit;
      end
      fwd_s2_q <= fwd_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_re) begin
      fwd_data_s1_q <= pend_data_q[rd_ptr_q[0]];
    end
    fwd_data_s2_q <= fwd_data_s1_q;
  end

  // Entry banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam logic BANK_SEL = 1'(unsigned'(bank));
    gob_ram_1r1w #(
        .DEPTH   (BANK_DEPTH),
        .WIDTH   (ENTRY_W),
        .LANES   (1),
        .READ2   (1'b0),
        .SUBBANKS(1)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (head_re && (rd_ptr_q[0] == BANK_SEL)),
        .raddr (rd_ptr_q[BANK_AW:1]),
        .rdata (bank_rdata[bank]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (unused_gnt2[bank]),
        .rdata2(unused_rdata2[bank]),
        .we    (pend_we_q[bank]),
        .waddr (pend_row_q[bank]),
        .wdata (pend_data_q[bank]),
        .wmask (1'b1)
    );
  end

  // Select the head entry two cycles after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_bank_s1_q <= 1'b0;
      head_bank_s2_q <= 1'b0;
    end else begin
      if (head_re) begin
        head_bank_s1_q <= rd_ptr_q[0];
      end
      head_bank_s2_q <= head_bank_s1_q;
    end
  end

  assign head          = fwd_s2_q ? fwd_data_s2_q : gob_excq_entry_t'(bank_rdata[head_bank_s2_q]);
  assign head_reason   = head.reason;
  assign head_locate   = head.locate;
  assign head_book     = head.book;
  assign head_order_id = head.order_id;
  assign head_seq      = head.seq;

endmodule
