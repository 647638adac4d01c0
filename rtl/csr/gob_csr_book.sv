// Per-book counters and stale causes

module gob_csr_book
  import gob_pkg::*;
#(
    parameter  bit          FAR_LEVELS = 1'b1,
    localparam int unsigned CAUSE_BITS = 6
) (
    input logic clk,
    input logic rst_n,

    gob_pipe_if.unit   pipe,
    gob_view_if.reader view,
    gob_bookst_if.csr  bookst,

    input logic              cmd_stale,
    input logic              locate_stale,
    input logic [BOOK_W-1:0] ctl_book,

    input  logic clear,
    output logic walking,

    input  logic                  rd_req,
    input  logic [    BOOK_W-1:0] rd_book,
    output logic                  rd_ack,
    output logic [          31:0] rd_applied,
    output logic [          31:0] rd_rejected,
    output logic [          31:0] rd_updates,
    output logic [CAUSE_BITS-1:0] rd_causes,

    output logic init_done
);

  localparam int unsigned CAUSE_PRICE_RANGE = 0;
  localparam int unsigned CAUSE_LEVEL_OVERFLOW = 1;
  localparam int unsigned CAUSE_FAR_FULL = 2;
  localparam int unsigned CAUSE_COMMAND = 3;
  localparam int unsigned CAUSE_ENGINE = 4;
  localparam int unsigned CAUSE_LOCATE = 5;
  localparam int unsigned SUBBANKS = NUM_BOOKS;

  typedef struct packed {
    logic        gen;
    logic [31:0] applied;
    logic [31:0] rejected;
    logic [31:0] updates;
  } gob_book_row_t;

  localparam int unsigned ROW_W = $bits(gob_book_row_t);

  // Generation and walks
  logic                       gen_q;
  logic                       rc_stale;
  logic          [BOOK_W-1:0] rc_stale_book;
  logic                       init_q;
  logic                       walk_q;
  logic          [BOOK_W-1:0] walk_row_q;

  // Read-modify-write from S10 to S13
  logic                       slot_s10;
  logic          [BOOK_W-1:0] book_s10;
  logic                       op_s10;
  logic                       walk_take;
  logic          [BOOK_W-1:0] addr_s10;
  logic                       op_s11_q;
  logic                       slot_s11_q;
  logic          [BOOK_W-1:0] addr_s11_q;
  logic                       op_s12_q;
  logic                       slot_s12_q;
  logic          [BOOK_W-1:0] addr_s12_q;
  logic          [ ROW_W-1:0] ram_rdata;
  logic                       event_s12;
  logic                       apply_s12;
  logic          [       1:0] published_s12;
  logic                       op_s13_q;
  logic          [BOOK_W-1:0] addr_s13_q;
  logic          [ ROW_W-1:0] rdata_s13_q;
  logic                       applied_s13_q;
  logic                       rejected_s13_q;
  logic          [       1:0] published_s13_q;
  gob_book_row_t              base_s13;
  gob_book_row_t              row_s13;
  gob_book_row_t              new_s13;

  // Rows written in the last three cycles
  logic                       wb1_q;
  logic          [BOOK_W-1:0] wb1_addr_q;
  gob_book_row_t              wb1_row_q;
  logic                       wb2_q;
  logic          [BOOK_W-1:0] wb2_addr_q;
  gob_book_row_t              wb2_row_q;
  logic                       wb3_q;
  logic          [BOOK_W-1:0] wb3_addr_q;
  gob_book_row_t              wb3_row_q;

  // Register reads on the second port
  logic                       rd_wait_q;
  logic                       rd_gnt;
  logic                       rd_shared;
  logic                       rd_take;
  logic                       rd_main1_q;
  logic                       rd_main2_q;
  logic                       rd1_q;
  logic                       rd2_q;
  logic          [BOOK_W-1:0] rd1_book_q;
  logic          [BOOK_W-1:0] rd2_book_q;
  logic          [ ROW_W-1:0] ram_rdata2;
  gob_book_row_t              rd_base;
  logic                       rd_current;

  // RAM ports
  logic                       ram_we;
  logic          [BOOK_W-1:0] ram_waddr;
  gob_book_row_t              ram_wdata;

  // Take engine drops where the recentering engines are built
  if (FAR_LEVELS) begin : g_rc_stale
    assign rc_stale      = bookst.rc_stale;
    assign rc_stale_book = bookst.rc_stale_book;
  end else begin : g_no_rc_stale
    assign rc_stale      = 1'b0;
    assign rc_stale_book = '0;
  end

  // Stale causes, in flops
  logic [ NUM_BOOKS-1:0][CAUSE_BITS-1:0] causes_q;
  logic                                  act_s12;
  logic [CAUSE_BITS-1:0]                 slot_causes;

  // Pick the book of a slot that can count: an event, a far pull that publishes, or the
  // rebuild slot that applies a CLEAR
  assign slot_s10 = pipe.s[10].valid
                 && ((pipe.s[10].tracked && pipe.s[10].kind != SLOT_ENGINE)
                     || (pipe.s[10].kind == SLOT_ENGINE && pipe.s[10].eng.pull_merge)
                     || (pipe.s[10].kind == SLOT_ENGINE && pipe.s[10].engine == ENG_SNAP
                         && pipe.s[10].eng.side_zero));
  assign book_s10 = (pipe.s[10].kind == SLOT_ENGINE) ? pipe.s[10].eng.book : pipe.s[10].book;

  // Walk the rows after a clear in cycles without such a slot
  assign walk_take = walk_q && !slot_s10;
  assign op_s10 = !init_q && (slot_s10 || walk_take);
  assign addr_s10 = slot_s10 ? book_s10 : walk_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s11_q   <= 1'b0;
      slot_s11_q <= 1'b0;
      op_s12_q   <= 1'b0;
      slot_s12_q <= 1'b0;
    end else begin
      op_s11_q   <= op_s10;
      slot_s11_q <= op_s10 && slot_s10;
      op_s12_q   <= op_s11_q;
      slot_s12_q <= slot_s11_q;
    end
  end

  always_ff @(posedge clk) begin
    addr_s11_q <= addr_s10;
    addr_s12_q <= addr_s11_q;
  end

  // Register the counts of the slot in S12 with its row
  // The published sides come from the side stage late in S12, so the add and the write-back
  // wait for S13, and the row takes the writes of the three cycles before it. A CLEAR is
  // counted with the first engine slot of its rebuild, where the snapshot unit applies it.
  assign event_s12 = slot_s12_q && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].tracked;
  assign apply_s12     = slot_s12_q && pipe.s[12].kind == SLOT_ENGINE
                      && pipe.s[12].engine == ENG_SNAP && pipe.s[12].eng.side_zero;
  assign published_s12 = view.valid ? (2'(view.side_mask[0]) + 2'(view.side_mask[1])) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s13_q        <= 1'b0;
      applied_s13_q   <= 1'b0;
      rejected_s13_q  <= 1'b0;
      published_s13_q <= 2'd0;
    end else begin
      op_s13_q <= op_s12_q;
      applied_s13_q   <= (event_s12 && pipe.s[12].exc == EXC_NONE
                          && pipe.s[12].evt.etype != EV_CLEAR) || apply_s12;
      rejected_s13_q <= event_s12 && pipe.s[12].exc != EXC_NONE;
      published_s13_q <= slot_s12_q ? published_s12 : 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    addr_s13_q  <= addr_s12_q;
    rdata_s13_q <= ram_rdata;
  end

  // Take the newest older write of the row, and a row of an older generation as zero
  always_comb begin
    if (wb1_q && wb1_addr_q == addr_s13_q) begin
      base_s13 = wb1_row_q;
    end else if (wb2_q && wb2_addr_q == addr_s13_q) begin
      base_s13 = wb2_row_q;
    end else if (wb3_q && wb3_addr_q == addr_s13_q) begin
      base_s13 = wb3_row_q;
    end else begin
      base_s13 = gob_book_row_t'(rdata_s13_q);
    end
    row_s13 = (base_s13.gen == gen_q) ? base_s13 : '0;
  end

  // Count the slot in S13
  always_comb begin
    new_s13          = row_s13;
    new_s13.gen      = gen_q;
    new_s13.applied  = row_s13.applied + 32'(applied_s13_q);
    new_s13.rejected = row_s13.rejected + 32'(rejected_s13_q);
    new_s13.updates  = row_s13.updates + 32'(published_s13_q);
  end

  // Write back, or zero every row after reset
  assign ram_we    = init_q || op_s13_q;
  assign ram_waddr = init_q ? walk_row_q : addr_s13_q;
  assign ram_wdata = init_q ? '0 : new_s13;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb1_q <= 1'b0;
      wb2_q <= 1'b0;
      wb3_q <= 1'b0;
    end else begin
      wb1_q <= op_s13_q;
      wb2_q <= wb1_q;
      wb3_q <= wb2_q;
    end
  end

  always_ff @(posedge clk) begin
    wb1_addr_q <= addr_s13_q;
    wb1_row_q  <= new_s13;
    wb2_addr_q <= wb1_addr_q;
    wb2_row_q  <= wb1_row_q;
    wb3_addr_q <= wb2_addr_q;
    wb3_row_q  <= wb2_row_q;
  end

  // Step the walks and the generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_q      <= 1'b0;
      init_q     <= 1'b1;
      walk_q     <= 1'b0;
      walk_row_q <= '0;
    end else if (init_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == BOOK_W'(NUM_BOOKS - 1)) begin
        init_q <= 1'b0;
      end
    end else if (clear) begin
      gen_q      <= !gen_q;
      walk_q     <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_take) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == BOOK_W'(NUM_BOOKS - 1)) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign walking   = init_q || walk_q;
  assign init_done = !init_q;

  // Read a book for the registers
  // The second port refuses a read of the row that the main port reads, so such a read takes the
  // main read's data instead.
  assign rd_shared = rd_wait_q && !init_q && op_s10 && addr_s10 == rd_book;
  assign rd_take   = rd_gnt || rd_shared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
      rd1_q     <= 1'b0;
      rd2_q     <= 1'b0;
    end else begin
      if (rd_take) begin
        rd_wait_q <= 1'b0;
      end else if (rd_req && !rd_wait_q && !rd1_q && !rd2_q && !rd_ack) begin
        rd_wait_q <= 1'b1;
      end
      rd1_q <= rd_take;
      rd2_q <= rd1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      rd1_book_q <= rd_book;
      rd_main1_q <= rd_shared;
    end
    rd2_book_q <= rd1_book_q;
    rd_main2_q <= rd_main1_q;
  end

  always_comb begin
    if (wb1_q && wb1_addr_q == rd2_book_q) begin
      rd_base = wb1_row_q;
    end else if (wb2_q && wb2_addr_q == rd2_book_q) begin
      rd_base = wb2_row_q;
    end else begin
      rd_base = gob_book_row_t'(rd_main2_q ? ram_rdata : ram_rdata2);
    end
    rd_current = rd_base.gen == gen_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ack <= 1'b0;
    end else begin
      rd_ack <= rd2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd2_q) begin
      rd_applied  <= rd_current ? rd_base.applied : '0;
      rd_rejected <= rd_current ? rd_base.rejected : '0;
      rd_updates  <= rd_current ? rd_base.updates : '0;
      rd_causes   <= causes_q[rd2_book_q];
    end
  end

  gob_ram_1r1w #(
      .DEPTH   (NUM_BOOKS),
      .WIDTH   (ROW_W),
      .LANES   (1),
      .READ2   (1'b1),
      .SUBBANKS(SUBBANKS)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (op_s10),
      .raddr (addr_s10),
      .rdata (ram_rdata),
      .re2   (rd_wait_q && !init_q && !rd_shared),
      .raddr2(rd_book),
      .gnt2  (rd_gnt),
      .rdata2(ram_rdata2),
      .we    (ram_we),
      .waddr (ram_waddr),
      .wdata (ram_wdata),
      .wmask (1'b1)
  );

  // Record stale causes, the clear first
  assign act_s12 = pipe.s[12].valid && pipe.s[12].tracked && !pipe.s[12].parked
                && (pipe.s[12].kind == SLOT_EVENT || pipe.s[12].kind == SLOT_REPLACE_ADD);

  always_comb begin
    slot_causes                       = '0;
    slot_causes[CAUSE_PRICE_RANGE]    = pipe.s[12].exc == EXC_PRICE_RANGE;
    slot_causes[CAUSE_LEVEL_OVERFLOW] = pipe.s[12].lvl_overflow;
    slot_causes[CAUSE_FAR_FULL]       = pipe.s[12].far_full;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      causes_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
        logic [CAUSE_BITS-1:0] bits;
        bits = clear ? '0 : causes_q[index];
        if (act_s12 && pipe.s[12].book == BOOK_W'(index)) begin
          bits = bits | slot_causes;
        end
        if (ctl_book == BOOK_W'(index)) begin
          bits[CAUSE_COMMAND] = bits[CAUSE_COMMAND] || cmd_stale;
          bits[CAUSE_LOCATE]  = bits[CAUSE_LOCATE] || locate_stale;
        end
        if (rc_stale && rc_stale_book == BOOK_W'(index)) begin
          bits[CAUSE_ENGINE] = 1'b1;
        end
        causes_q[index] <= bits;
      end
    end
  end

endmodule
