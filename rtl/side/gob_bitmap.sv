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
  localparam int unsigned ROWS = LVL_ROWS_PER_WIN;
  localparam int unsigned SUM_W = RING_W + 1;
  localparam int unsigned PREFIX_STEPS = (ROWS > 1) ? $clog2(ROWS) : 1;

  typedef logic [WIN_TICKS-1:0] bm_row_t;
  typedef logic [WIN_TICKS-1:0] bm_bits_t;

  logic     [      BOOK_W-1:0] walk_book;

  logic     [       SIDES-1:0] ram_re;
  bm_row_t                     ram_rdata       [           SIDES];
  logic     [       SIDES-1:0] ram_we;
  logic     [      BOOK_W-1:0] ram_waddr;
  bm_row_t                     ram_wdata;

  bm_bits_t                    row_s7;
  bm_bits_t                    row_s8;
  bm_bits_t                    row_s9;
  bm_bits_t                    row_s10;
  bm_bits_t                    row_s11;
  bm_bits_t                    written         [       FWD_DEPTH];
  logic                        op_s12;
  logic     [      BOOK_W-1:0] book_s12;
  logic                        side_s12;
  bm_bits_t                    bits_s12;

  bm_bits_t                    s6_row;
  bm_bits_t                    s6_rank_bits;
  logic     [     S7_NEXT-1:0] s6_found;
  logic     [  LVL_RROW_W-1:0] s6_rank_row     [         S7_NEXT];
  logic     [NEXT_COUNT_W-1:0] s6_running      [LVL_ROWS_PER_WIN];
  bm_bits_t                    written_rank;
  logic     [       SUM_W-1:0] s11_sum         [            ROWS];
  logic     [       SUM_W-1:0] written_sum     [            ROWS];
  logic     [  LVL_RROW_W-1:0] tail_row;
  logic     [  LVL_SLOT_W-1:0] tail_slot;
  logic     [       SUM_W-1:0] tail_count;
  logic     [       SUM_W-1:0] tail_sum;
  logic     [NEXT_COUNT_W-1:0] s7_running      [            ROWS];
  logic     [WIN_BUCKET_W-1:0] rotation_s7;
  logic     [     S7_NEXT-1:0] s7_found;
  logic     [  LVL_RROW_W-1:0] s7_rank_row     [         S7_NEXT];

  bm_bits_t                    s11_row;
  bm_bits_t                    s11_bits;
  bm_bits_t                    s10_row;
  bm_bits_t                    pre_rank_s11;
  logic     [ LVL_PER_ROW-1:0] refill_bits_s11;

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

  // Read both sides at the S4 book
  for (genvar side = 0; side < SIDES; side++) begin : g_read
    assign ram_re[side] = init_done && pipe.s[4].valid;
    assign bm.s6_bits[side] = ram_rdata[side];
  end

  // S6: take the newest written row of the slot's side and search it from the cache tail
  always_comb begin
    s6_row = ram_rdata[slot_side(pipe.s[6])];
    for (int age = S6_FWD - 1; age >= 1; age--) begin
      if (bm.s6_fwd_sel[age]) begin
        s6_row = (age == 1) ? bits_s12 : written[age-1];
      end
    end
  end

  assign s6_rank_bits = rank_order(s6_row, bm.s6_rotation, slot_side(pipe.s[6]));

  gob_bm_rowfind #(
      .NTH(S7_NEXT)
  ) u_rowfind (
      .rank_bits    (s6_rank_bits),
      .from_valid   (bm.s6_from_valid),
      .from_rank    (bm.s6_from_rank),
      .found        (s6_found),
      .rank_row     (s6_rank_row),
      .running_count(s6_running)
  );

  always_ff @(posedge clk) begin
    bm.s7_found[0]   <= s6_found;
    bm.s7_running[0] <= s6_running;
    for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
      bm.s7_rrow[0][nth] <=
          ring_row_of_rank_row(s6_rank_row[nth], bm.s6_rotation, slot_side(pipe.s[6]));
    end
  end

  // S11: count the levels of the row written now up to the end of each rank row, so that the
  // search of the next cycle waits only for the row of its tail. The rows are counted in ring
  // order and only the counts are put in rank order, to keep the wide reorder off this path.
  always_comb begin
    logic [SUM_W-1:0] ring_count[ROWS];
    logic [SUM_W-1:0] sum[PREFIX_STEPS+1][ROWS];
    for (int unsigned row = 0; row < ROWS; row++) begin
      ring_count[row] = SUM_W'(unsigned'($countones(s11_bits[row*LVL_PER_ROW+:LVL_PER_ROW])));
    end
    for (int unsigned row = 0; row < ROWS; row++) begin
      sum[0][row] = ring_count[
          ring_row_of_rank_row(LVL_RROW_W'(row), bm.s11_rotation, slot_side(pipe.s[11]))];
    end
    for (int unsigned step = 0; step < PREFIX_STEPS; step++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        sum[step+1][row] = (row >= (1 << step)) ? sum[step][row] + sum[step][row-(1<<step)]
                                               : sum[step][row];
      end
    end
    for (int unsigned row = 0; row < ROWS; row++) begin
      s11_sum[row] = sum[PREFIX_STEPS][row];
    end
  end

  always_ff @(posedge clk) begin
    written_sum <= s11_sum;
  end

  // S7: search the row written in the last cycle alike, for a slot right behind its writer. The
  // levels past the tail in its own row are counted here, and the rows after it from the sums.
  assign tail_row  = bm.s7_from_rank[RING_W-1:LVL_SLOT_W];
  assign tail_slot = bm.s7_from_rank[LVL_SLOT_W-1:0];

  always_comb begin
    logic [LVL_PER_ROW-1:0] tail_bits;
    tail_bits = written_rank[{tail_row, LVL_SLOT_W'(0)}+:LVL_PER_ROW];
    for (int unsigned slot = 0; slot < LVL_PER_ROW; slot++) begin
      if (LVL_SLOT_W'(slot) <= tail_slot) begin
        tail_bits[slot] = 1'b0;
      end
    end
    tail_count = SUM_W'(unsigned'($countones(tail_bits)));
  end

  assign tail_sum = written_sum[tail_row];

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      logic [SUM_W-1:0] through;
      through = written_sum[row];
      if (bm.s7_from_valid) begin
        through = (LVL_RROW_W'(row) < tail_row) ? '0 : tail_count + (written_sum[row] - tail_sum);
      end
      s7_running[row] = (through >= SUM_W'(S7_NEXT)) ? NEXT_COUNT_W'(S7_NEXT)
                                                      : NEXT_COUNT_W'(through);
    end
    for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
      s7_found[nth]    = s7_running[ROWS-1] > NEXT_COUNT_W'(nth);
      s7_rank_row[nth] = '0;
      for (int row = ROWS - 1; row >= 0; row--) begin
        if (s7_running[row] > NEXT_COUNT_W'(nth)) begin
          s7_rank_row[nth] = LVL_RROW_W'(unsigned'(row));
        end
      end
    end
  end

  assign bm.s7_running[1] = s7_running;

  // Use the S7 window, which a slot right behind the writer shares with it
  always_comb begin
    bm.s7_found[1] = s7_found;
    for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
      bm.s7_rrow[1][nth] = ring_row_of_rank_row(s7_rank_row[nth], rotation_s7, pipe.s[7].side);
    end
  end

  always_ff @(posedge clk) begin
    rotation_s7 <= bm.s6_rotation;
  end

  // Take the slot's own tick from both rows
  always_ff @(posedge clk) begin
    bm.s7_own_set[0] <= s6_row[pipe.s[6].offset[RING_W-1:0]];
  end

  assign bm.s7_own_set[1] = written[0][pipe.s[7].offset[RING_W-1:0]];

  // Carry the RAM row of the slot's own side to S10, where every newer written row is taken
  always_ff @(posedge clk) begin
    row_s7  <= ram_rdata[slot_side(pipe.s[6])];
    row_s8  <= row_s7;
    row_s9  <= row_s8;
    row_s10 <= row_s9;
  end

  // S10: take the newest written row for the S11 slot, and rank it and pick its refill lanes
  // ahead of the loop. A side placed by the S11 slot is empty, so the window it is ranked in
  // does not matter.
  always_comb begin
    s10_row = row_s10;
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (bm.s10_fwd_sel[age]) begin
        s10_row = (age == 1) ? bits_s12 : written[age-1];
      end
    end
    if (bm.s10_fwd_sel[0]) begin
      s10_row = s11_bits;
    end
  end

  always_ff @(posedge clk) begin
    row_s11         <= s10_row;
    pre_rank_s11    <= rank_order(s10_row, bm.s10_rotation, slot_side(pipe.s[10]));
    refill_bits_s11 <= s10_row[{bm.s10_rrow, LVL_SLOT_W'(0)}+:LVL_PER_ROW];
  end

  // Start the S11 loop from its own register, loaded with the last result when it is newest
  assign s11_row = row_s11;

  // Set or clear the level's bit, or zero the row with the cache
  always_comb begin
    s11_bits = s11_row;
    if (bm.s11_set) begin
      s11_bits[pipe.s[11].offset[RING_W-1:0]] = 1'b1;
    end
    if (bm.s11_clear) begin
      s11_bits[pipe.s[11].offset[RING_W-1:0]] = 1'b0;
    end
    if (bm.s11_zero) begin
      s11_bits = '0;
    end
  end

  assign bm.s11_pre_rank_bits = pre_rank_s11;
  assign bm.s11_refill_bits = refill_bits_s11;
  assign bm.s11_rank_bits = rank_order(s11_bits, bm.s11_rotation, slot_side(pipe.s[11]));

  // Take an engine's row at S12, and keep it in the record of written rows from age 1 on
  always_comb begin
    bits_s12 = written[0];
    if (bm.s12_we) begin
      bits_s12 = bm.s12_bits;
    end
    if (bm.s12_zero) begin
      bits_s12 = '0;
    end
  end

  // Keep the rows written ahead of the RAM
  always_ff @(posedge clk) begin
    written[0]   <= s11_bits;
    written[1]   <= bits_s12;
    written_rank <= bm.s11_rank_bits;
    for (int unsigned age = 2; age < FWD_DEPTH; age++) begin
      written[age] <= written[age-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s12 <= 1'b0;
    end else begin
      op_s12 <= bm.s11_op;
    end
  end

  always_ff @(posedge clk) begin
    book_s12 <= slot_book(pipe.s[11]);
    side_s12 <= slot_side(pipe.s[11]);
  end

  // Occupied buckets of the S12 side before and after its slot
  always_ff @(posedge clk) begin
    for (int unsigned bucket = 0; bucket < WIN_BUCKETS; bucket++) begin
      bm.s12_pre_buckets[bucket] <= |s11_row[bucket*BUCKET_TICKS+:BUCKET_TICKS];
    end
  end

  always_comb begin
    for (int unsigned bucket = 0; bucket < WIN_BUCKETS; bucket++) begin
      bm.s12_post_buckets[bucket] = |bits_s12[bucket*BUCKET_TICKS+:BUCKET_TICKS];
    end
  end

  assign bm.s12_rank_bits = written_rank;

  // Write back in S12, or zero during the walk; a CLEAR zeroes both sides. The row search
  // counts levels per level-store row, so no word summary is stored.
  assign ram_waddr = init_done ? book_s12 : walk_book;
  assign ram_wdata = init_done ? bits_s12 : '0;
  for (genvar side = 0; side < SIDES; side++) begin : g_write
    assign ram_we[side] = !init_done
        || (op_s12 && (side_s12 == 1'(unsigned'(side)) || bm.s12_zero));
  end

  // One RAM per side. The second read port is not used, so its outputs stay open.
  for (genvar side = 0; side < SIDES; side++) begin : g_ram
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(NUM_BOOKS),
        .WIDTH(WIN_TICKS)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (ram_re[side]),
        .raddr (slot_book(pipe.s[4])),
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
