// Occupancy bitmaps of both sides

module gob_bitmap
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           gob_pipe_if.unit pipe,
           gob_bm_if.bitmap bm,
    output logic            init_done
);

  localparam int unsigned SIDES = 2;

  typedef logic [BM_ROW_W-1:0] bm_row_t;
  typedef logic [WIN_TICKS-1:0] bm_bits_t;

  logic     [    BOOK_W-1:0] walk_book;

  logic     [     SIDES-1:0] ram_re;
  bm_row_t                   ram_rdata    [    SIDES];
  logic     [     SIDES-1:0] ram_we;
  logic     [    BOOK_W-1:0] ram_waddr;
  bm_row_t                   ram_wdata;

  bm_bits_t                  row_s8;
  bm_bits_t                  row_s9;
  bm_bits_t                  row_s10;
  bm_bits_t                  row_s11;
  bm_bits_t                  written      [FWD_DEPTH];
  logic     [  BM_WORDS-1:0] summary_s12;
  logic                      op_s12;
  logic                      s8_last;
  logic                      s11_last;

  bm_bits_t                  s8_row;
  bm_bits_t                  s7_row;
  bm_bits_t                  rank_s8;
  bm_bits_t                  written_rank;
  logic     [ WIN_TICKS-1:0] s8_rank_bits [        2];
  logic     [   S8_NEXT-1:0] s8_found     [        2];
  logic     [LVL_RROW_W-1:0] s8_rank_row  [        2] [S8_NEXT];

  bm_bits_t                  s11_row;
  bm_bits_t                  s11_bits;
  logic     [  BM_WORDS-1:0] s11_summary;

  // Reorder ring bits into search rank order
  function automatic logic [WIN_TICKS-1:0] rank_order(
      input logic [WIN_TICKS-1:0] ring, input logic [WIN_BUCKET_W-1:0] rotation, input logic side);
    logic [WIN_TICKS-1:0] position;
    case (rotation)
      2'd1:    position = {ring[BUCKET_TICKS-1:0], ring[WIN_TICKS-1:BUCKET_TICKS]};
      2'd2:    position = {ring[2*BUCKET_TICKS-1:0], ring[WIN_TICKS-1:2*BUCKET_TICKS]};
      2'd3:    position = {ring[3*BUCKET_TICKS-1:0], ring[WIN_TICKS-1:3*BUCKET_TICKS]};
      default: position = ring;
    endcase
    if (side == SIDE_ASK) begin
      return position;
    end
    return {<<{position}};
  endfunction

  // Walk both sides to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_book <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      walk_book <= walk_book + 1'b1;
      if (walk_book == BOOK_W'(NUM_BOOKS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Read both sides at the S5 book
  for (genvar side = 0; side < SIDES; side++) begin : g_read
    assign ram_re[side] = init_done && pipe.s[5].valid;
  end

  // Carry the words of the slot's own side from S7 to S11, taking older written rows at S7 and
  // S10 and leaving only the row written in the last cycle for S8 and S11. The summary bits are
  // rebuilt at S11.
  always_comb begin
    s7_row = ram_rdata[pipe.s[7].side][WIN_TICKS-1:0];
    for (int age = S8_FWD - 1; age >= 1; age--) begin
      if (bm.s7_fwd_sel[age]) begin
        s7_row = written[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    row_s8  <= s7_row;
    rank_s8 <= rank_order(s7_row, bm.s7_rotation, pipe.s[7].side);
    row_s9  <= s8_row;
    row_s10 <= row_s9;
    row_s11 <= row_s10;
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (bm.s10_fwd_sel[age]) begin
        row_s11 <= written[age-1];
      end
    end
  end

  // Take the row written in the last cycle at S8
  assign s8_row = s8_last ? written[0] : row_s8;

  // Search the older row and the row written in the last cycle alike
  assign s8_rank_bits[0] = rank_s8;
  assign s8_rank_bits[1] = written_rank;

  for (genvar source = 0; source < 2; source++) begin : g_rowfind
    gob_bm_rowfind #(
        .NTH(S8_NEXT)
    ) u_rowfind (
        .rank_bits (s8_rank_bits[source]),
        .from_valid(bm.s8_from_valid[source]),
        .from_rank (bm.s8_from_rank[source]),
        .found     (s8_found[source]),
        .rank_row  (s8_rank_row[source])
    );
  end

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      bm.s8_found[source] = s8_found[source];
      for (int unsigned nth = 0; nth < S8_NEXT; nth++) begin
        bm.s8_rank_row[source][nth] = s8_rank_row[source][nth];
        bm.s8_rrow[source][nth] =
            ring_row_of_rank_row(s8_rank_row[source][nth], bm.s8_rotation[source], pipe.s[8].side);
      end
    end
  end

  // Take the row written in the last cycle at S11
  assign s11_row = s11_last ? written[0] : row_s11;

  // Set or clear the level's bit and its word summary
  always_comb begin
    s11_bits = s11_row;
    if (bm.s11_op && bm.s11_set) begin
      s11_bits[pipe.s[11].offset[RING_W-1:0]] = 1'b1;
    end
    if (bm.s11_op && bm.s11_clear) begin
      s11_bits[pipe.s[11].offset[RING_W-1:0]] = 1'b0;
    end
    for (int unsigned word = 0; word < BM_WORDS; word++) begin
      s11_summary[word] = |s11_bits[word*BM_WORD_W+:BM_WORD_W];
    end
  end

  assign bm.s11_rank_bits = rank_order(s11_bits, bm.s11_rotation, pipe.s[11].side);

  // Keep the rows written ahead of the RAM
  always_ff @(posedge clk) begin
    written[0]   <= s11_bits;
    written_rank <= bm.s11_rank_bits;
    summary_s12  <= s11_summary;
    for (int unsigned age = 1; age < FWD_DEPTH; age++) begin
      written[age] <= written[age-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s12   <= 1'b0;
      s8_last  <= 1'b0;
      s11_last <= 1'b0;
    end else begin
      op_s12   <= bm.s11_op;
      s8_last  <= bm.s7_fwd_sel[0];
      s11_last <= bm.s10_fwd_sel[0];
    end
  end

  // Write back in S12, or zero during the walk
  assign ram_waddr = init_done ? pipe.s[12].book : walk_book;
  assign ram_wdata = init_done ? {summary_s12, written[0]} : '0;
  for (genvar side = 0; side < SIDES; side++) begin : g_write
    assign ram_we[side] = !init_done || (op_s12 && pipe.s[12].side == 1'(unsigned'(side)));
  end

  // One RAM per side. The second read port is not used, so its outputs stay open.
  for (genvar side = 0; side < SIDES; side++) begin : g_ram
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(NUM_BOOKS),
        .WIDTH(BM_ROW_W)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (ram_re[side]),
        .raddr (pipe.s[5].book),
        .rdata (ram_rdata[side]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (),
        .rdata2(),
        .we    (ram_we[side]),
        .waddr (ram_waddr),
        .wdata (ram_wdata),
        .wmask (1'b1)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
