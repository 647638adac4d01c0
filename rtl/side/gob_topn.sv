// Top-N caches of both sides and change detection

module gob_topn
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB
) (
    input  logic                clk,
    input  logic                rst_n,
           gob_pipe_if.unit     pipe,
           gob_book_if.reader   book,
           gob_level_if.reader  level,
           gob_refill_if.topn   refill,
           gob_bookst_if.reader bookst,
           gob_view_if.topn     view,
           gob_bm_if.topn       bm,
    output logic                init_done
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned PATCHES = 3;

  // Level written by a slot in S11 and still missing from a refill row
  typedef struct packed {
    logic                valid;
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          value;
  } level_note_t;

  logic          [      BOOK_W-1:0] walk_book;

  logic          [       SIDES-1:0] ram_re;
  logic          [  TOPN_ROW_W-1:0] ram_rdata          [    SIDES];
  logic          [       SIDES-1:0] ram_we;
  logic          [      BOOK_W-1:0] ram_waddr;
  logic          [  TOPN_ROW_W-1:0] ram_wdata;

  logic          [     PRICE_W-1:0] base_s6;
  logic          [     PRICE_W-1:0] base_s7;
  logic          [     PRICE_W-1:0] base_s8;
  logic          [     PRICE_W-1:0] base_s9;
  logic          [     PRICE_W-1:0] base_s10;
  logic          [     PRICE_W-1:0] base_s11;
  logic          [     PRICE_W-1:0] base_s12;

  gob_topn_row_t                    rows_s7            [    SIDES];
  gob_topn_row_t                    rows_s8            [    SIDES];
  gob_topn_row_t                    rows_s9            [    SIDES];
  gob_topn_row_t                    rows_s10           [    SIDES];
  gob_topn_row_t                    rows_s11           [    SIDES];

  logic          [   FWD_DEPTH-1:0] written_valid;
  logic          [      BOOK_W-1:0] written_book       [FWD_DEPTH];
  logic          [   FWD_DEPTH-1:0] written_side;
  gob_topn_row_t                    written_row        [FWD_DEPTH];
  logic          [      RING_W-1:0] written_tail       [FWD_DEPTH];
  logic          [      RING_W-1:0] s11_tail;
  logic          [      RING_W-1:0] s11_tail_rank;

  logic          [      S6_FWD-1:0] s6_sel_next        [    SIDES];
  logic          [      S6_FWD-1:0] s6_sel             [    SIDES];
  logic          [   FWD_DEPTH-1:0] s11_sel_next       [    SIDES];
  gob_topn_row_t                    ram_row            [    SIDES];
  logic          [      USED_W-1:0] s6_used;
  logic          [      RING_W-1:0] s6_tail;
  logic          [WIN_BUCKET_W-1:0] s6_rotation;
  logic                             s6_last_older;
  logic                             s6_s10_older;
  logic          [      USED_W-1:0] s7_used;
  logic          [WIN_BUCKET_W-1:0] s7_rotation;
  logic          [      RING_W-1:0] s7_tail;
  logic                             s7_last_older;
  logic                             s7_s11_older;
  logic                             op_s7;
  logic          [       OLDER-1:0] s7_older;
  logic          [       OLDER-1:0] s7_removal;
  logic          [       OLDER-1:0] s7_adding;
  logic          [    OFFSET_W-1:0] s7_own_offset      [    OLDER];
  logic          [       OLDER-1:0] s7_older_refill;
  logic          [  LVL_RROW_W-1:0] s7_older_rrow      [    OLDER];
  logic                             s7_want;
  logic          [  LVL_RROW_W-1:0] s7_want_rrow;
  logic          [      RING_W-1:0] written_tail_rank;
  logic          [             1:0] s7_want_source;
  logic          [  LVL_RROW_W-1:0] s7_want_rrow_source[        2];
  logic                             refill_req_s8;
  logic                             refill_side_s8;
  logic          [      BOOK_W-1:0] refill_book_s8;
  logic          [  LVL_RROW_W-1:0] refill_rrow_s8;
  logic                             refill_s9;
  logic                             refill_s10;
  logic                             refill_s11;
  logic          [  LVL_RROW_W-1:0] rrow_s9;
  logic          [  LVL_RROW_W-1:0] rrow_s10;
  logic          [  LVL_RROW_W-1:0] rrow_s11;
  gob_level_t                       lane_s10           [    LANES];
  gob_level_t                       lane_s11           [    LANES];
  level_note_t                      note               [  PATCHES];
  level_note_t                      note_s12;
  level_note_t                      note_s13;

  logic                             op_s11;
  logic          [       SIDES-1:0] s11_last;
  gob_topn_row_t                    op_row_s11;
  logic          [      RING_W-1:0] op_tail_rank_s11;
  logic          [    BUCKET_W-1:0] win_bucket_s11;
  logic          [      RING_W-1:0] s10_tail;
  logic          [WIN_BUCKET_W-1:0] s10_rotation;
  logic          [      RING_W-1:0] op_rank_s11;
  logic          [      RING_W-1:0] lane_rank_s11      [    LANES];
  logic          [       LANES-1:0] own_lane_s11;
  gob_topn_row_t                    s11_op_row;
  gob_topn_row_t                    s11_row            [    SIDES];
  gob_topn_row_t                    s11_next;
  logic                             s11_set;
  logic                             s11_clear;

  logic                             op_s12;
  gob_shown_t                       pre_s12;
  gob_shown_t                       kept_s12           [    SIDES];
  gob_shown_t                       post_s12           [    SIDES];
  logic                             changed;
  logic          [             1:0] change_mask;
  logic          [             1:0] publish_mask;
  logic          [             1:0] replace_mask;
  logic                             slot_s12;
  logic                             replace_first;
  logic                             replace_second;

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

  // Read both sides at the S4 book and carry the base along
  for (genvar side = 0; side < SIDES; side++) begin : g_read
    assign ram_re[side] = init_done && pipe.s[4].valid;
  end

  always_ff @(posedge clk) begin
    base_s6  <= book.base;
    base_s7  <= base_s6;
    base_s8  <= base_s7;
    base_s9  <= base_s8;
    base_s10 <= base_s9;
    base_s11 <= base_s10;
    base_s12 <= base_s11;
  end

  // Carry both RAM rows from S6 to S11
  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      rows_s7[side]  <= ram_rdata[side];
      rows_s8[side]  <= rows_s7[side];
      rows_s9[side]  <= rows_s8[side];
      rows_s10[side] <= rows_s9[side];
    end
  end

  // Match the S5 book against the rows that will be newest at S6, for both sides because the
  // slot's side is not known before S6. The slot now in S11 writes the row of age 1.
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s6_sel_next[side] = '0;
      for (int age = S6_FWD - 1; age >= 2; age--) begin
        if (written_valid[age-2] && written_book[age-2] == pipe.s[5].book
            && written_side[age-2] == 1'(side)) begin
          s6_sel_next[side] = S6_FWD'(1'b1) << age;
        end
      end
      if (op_s11 && pipe.s[11].book == pipe.s[5].book && pipe.s[11].side == 1'(side)) begin
        s6_sel_next[side] = S6_FWD'(2);
      end
    end
  end

  // Pick the newest written row at S10 for the S11 slot, and mark the one written just before
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s11_sel_next[side] = '0;
      for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
        if (written_valid[age-1] && written_book[age-1] == pipe.s[10].book
            && written_side[age-1] == 1'(side)) begin
          s11_sel_next[side] = FWD_DEPTH'(1'b1) << age;
        end
      end
      if (op_s11 && pipe.s[11].book == pipe.s[10].book && pipe.s[11].side == 1'(side)) begin
        s11_sel_next[side] = FWD_DEPTH'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s11_last <= '0;
      for (int unsigned side = 0; side < SIDES; side++) begin
        s6_sel[side] <= '0;
      end
    end else begin
      for (int unsigned side = 0; side < SIDES; side++) begin
        s11_last[side] <= s11_sel_next[side][0];
        s6_sel[side]   <= s6_sel_next[side];
      end
    end
  end

  // S6: take the newest written row of the slot's side. The window comes from the RAM row,
  // because no slot changes it.
  for (genvar side = 0; side < SIDES; side++) begin : g_ram_row
    assign ram_row[side] = ram_rdata[side];
  end

  always_comb begin
    s6_used = ram_row[pipe.s[6].side].cache.used;
    s6_tail = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == ram_row[pipe.s[6].side].cache.used) begin
        s6_tail = ram_row[pipe.s[6].side].cache.entry[k].offset[RING_W-1:0];
      end
    end
    for (int age = S6_FWD - 1; age >= 1; age--) begin
      if (s6_sel[pipe.s[6].side][age]) begin
        s6_used = written_row[age-1].cache.used;
        s6_tail = written_tail[age-1];
      end
    end
  end

  assign s6_rotation = ram_row[pipe.s[6].side].win_bucket[WIN_BUCKET_W-1:0];
  assign bm.s6_fwd_sel = s6_sel[pipe.s[6].side];
  assign bm.s6_rotation = s6_rotation;
  assign bm.s6_from_valid = s6_used != '0;
  assign bm.s6_from_rank = rank_of_ring(s6_tail, s6_rotation, pipe.s[6].side);

  // Mark the slot that writes the row of the next cycle, and the older slot of the side whose
  // level operation is exact by S7
  assign s6_last_older = op_s11 && pipe.s[11].book == pipe.s[6].book
                      && pipe.s[11].side == pipe.s[6].side;
  assign s6_s10_older = pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid
                     && pipe.s[10].kind != SLOT_ENGINE && pipe.s[10].book == pipe.s[6].book
                     && pipe.s[10].side == pipe.s[6].side;

  always_ff @(posedge clk) begin
    s7_used     <= s6_used;
    s7_rotation <= s6_rotation;
    s7_tail     <= s6_tail;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_last_older <= 1'b0;
      s7_s11_older  <= 1'b0;
    end else begin
      s7_last_older <= s6_last_older;
      s7_s11_older  <= s6_s10_older;
    end
  end

  // S7: classify the older slots of the side in flight, oldest first. The oldest has its level
  // operation, the others only the sign of their count change.
  assign op_s7 = pipe.s[7].valid && pipe.s[7].tracked && pipe.s[7].lvl_valid
              && pipe.s[7].kind != SLOT_ENGINE;

  always_comb begin
    s7_older[0]   = s7_s11_older && level.valid;
    s7_removal[0] = level.old_level.count != '0 && level.new_level.count == '0;
    s7_adding[0]  = level.old_level.count == '0 && level.new_level.count != '0;
    for (int unsigned k = 1; k < OLDER; k++) begin
      s7_older[k]   = pipe.side_older[OLDER-1-k] && pipe.s[11-k].kind != SLOT_ENGINE;
      s7_removal[k] = !pipe.s[11-k].lvl_add && pipe.s[11-k].lvl_cnt;
      s7_adding[k]  = pipe.s[11-k].lvl_add && pipe.s[11-k].lvl_cnt;
    end
    for (int unsigned k = 0; k < OLDER; k++) begin
      s7_own_offset[k] = pipe.s[11-k].offset;
    end
  end

  assign s7_older_refill  = {refill_req_s8, refill_s9, refill_s10, refill_s11};
  assign s7_older_rrow[0] = rrow_s11;
  assign s7_older_rrow[1] = rrow_s10;
  assign s7_older_rrow[2] = rrow_s9;
  assign s7_older_rrow[3] = refill_rrow_s8;

  // Search the row written in the last cycle from its own tail
  always_ff @(posedge clk) begin
    written_tail_rank <= s11_tail_rank;
  end

  assign bm.s7_from_rank = written_tail_rank;

  // Predict for the older row and for the row written in the last cycle, and pick late
  for (genvar source = 0; source < 2; source++) begin : g_predict
    gob_topn_predict u_predict (
        .side        (pipe.s[7].side),
        .older       (s7_older),
        .removal     (s7_removal),
        .adding      (s7_adding),
        .own_offset  (s7_own_offset),
        .older_refill(s7_older_refill),
        .older_rrow  (s7_older_rrow),
        .used        ((source == 0) ? s7_used : written_row[0].cache.used),
        .rotation    (s7_rotation),
        .tail_offset ((source == 0) ? s7_tail : written_tail[0]),
        .found       (bm.s7_found[source]),
        .rrow        (bm.s7_rrow[source]),
        .rank_row    (bm.s7_rank_row[source]),
        .want        (s7_want_source[source]),
        .want_rrow   (s7_want_rrow_source[source])
    );
  end

  assign s7_want      = s7_last_older ? s7_want_source[1] : s7_want_source[0];
  assign s7_want_rrow = s7_last_older ? s7_want_rrow_source[1] : s7_want_rrow_source[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_req_s8 <= 1'b0;
    end else begin
      refill_req_s8 <= op_s7 && s7_want;
    end
  end

  always_ff @(posedge clk) begin
    refill_side_s8 <= pipe.s[7].side;
    refill_book_s8 <= pipe.s[7].book;
    refill_rrow_s8 <= s7_want_rrow;
  end

  assign refill.req  = refill_req_s8;
  assign refill.side = refill_side_s8;
  assign refill.book = refill_book_s8;
  assign refill.rrow = refill_rrow_s8;

  // Follow the request to its data, taking every request as served. The level store answers a
  // row that its main read also presents from that read, so the grant is left to the checker and
  // no path runs through it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_s9  <= 1'b0;
      refill_s10 <= 1'b0;
    end else begin
      refill_s9  <= refill.req;
      refill_s10 <= refill_s9;
    end
  end

  always_ff @(posedge clk) begin
    rrow_s9  <= refill.rrow;
    rrow_s10 <= rrow_s9;
  end

  // S10: take the newest written rows of both sides for the S11 slot
  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      rows_s11[side] <= rows_s10[side];
      for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
        if (s11_sel_next[side][age]) begin
          rows_s11[side] <= written_row[age-1];
        end
      end
    end
  end

  // Load the slot's own side with the loop result when the slot just ahead wrote it, so that
  // the loop starts from a register and not from a wide late select
  always_comb begin
    s10_tail = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == rows_s10[pipe.s[10].side].cache.used) begin
        s10_tail = rows_s10[pipe.s[10].side].cache.entry[k].offset[RING_W-1:0];
      end
    end
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (s11_sel_next[pipe.s[10].side][age]) begin
        s10_tail = written_tail[age-1];
      end
    end
  end

  // Rank the slot's level and the refill lanes one stage early
  assign s10_rotation = rows_s10[pipe.s[10].side].win_bucket[WIN_BUCKET_W-1:0];

  always_ff @(posedge clk) begin
    op_rank_s11 <= rank_of_ring(pipe.s[10].offset[RING_W-1:0], s10_rotation, pipe.s[10].side);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_rank_s11[lane] <= rank_of_ring(
          {rrow_s10, LVL_SLOT_W'(lane)}, s10_rotation, pipe.s[10].side
      );
      own_lane_s11[lane] <= pipe.s[10].offset[RING_W-1:0] == {rrow_s10, LVL_SLOT_W'(lane)};
    end
  end

  always_ff @(posedge clk) begin
    win_bucket_s11 <= rows_s10[pipe.s[10].side].win_bucket;
    op_row_s11 <= rows_s10[pipe.s[10].side];
    op_tail_rank_s11 <= rank_of_ring(
        s10_tail, rows_s10[pipe.s[10].side].win_bucket[WIN_BUCKET_W-1:0], pipe.s[10].side
    );
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (s11_sel_next[pipe.s[10].side][age]) begin
        op_row_s11 <= written_row[age-1];
      end
    end
    if (s11_sel_next[pipe.s[10].side][0]) begin
      op_row_s11       <= s11_next;
      op_tail_rank_s11 <= s11_tail_rank;
    end
  end

  // S10: patch the refill row with the three levels written since its read
  assign note[0] = note_s13;
  assign note[1] = note_s12;
  always_comb begin
    note[2].valid  = op_s11;
    note[2].book   = pipe.s[11].book;
    note[2].side   = pipe.s[11].side;
    note[2].offset = pipe.s[11].offset;
    note[2].value  = level.new_level;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_s10[lane] = refill.data[lane*LEVEL_W+:LEVEL_W];
    end
    for (int unsigned patch = 0; patch < PATCHES; patch++) begin
      if (note[patch].valid && note[patch].book == pipe.s[10].book
          && note[patch].side == pipe.s[10].side
          && note[patch].offset[RING_W-1:LVL_SLOT_W] == rrow_s10) begin
        lane_s10[note[patch].offset[LVL_SLOT_W-1:0]] = note[patch].value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_s11     <= 1'b0;
      note_s12.valid <= 1'b0;
      note_s13.valid <= 1'b0;
    end else begin
      refill_s11     <= refill_s10;
      note_s12.valid <= note[2].valid;
      note_s13.valid <= note_s12.valid;
    end
  end

  always_ff @(posedge clk) begin
    rrow_s11        <= rrow_s10;
    lane_s11        <= lane_s10;
    note_s12.book   <= note[2].book;
    note_s12.side   <= note[2].side;
    note_s12.offset <= note[2].offset;
    note_s12.value  <= note[2].value;
    note_s13.book   <= note_s12.book;
    note_s13.side   <= note_s12.side;
    note_s13.offset <= note_s12.offset;
    note_s13.value  <= note_s12.value;
  end

  // Take the newest state of both sides at S11
  assign op_s11 = pipe.s[11].valid && pipe.s[11].tracked && pipe.s[11].lvl_valid
               && pipe.s[11].kind != SLOT_ENGINE && level.valid;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s11_row[side] = s11_last[side] ? written_row[0] : rows_s11[side];
    end
  end

  // Apply the slot's level to its side; only the old count matters to the cache
  assign bm.s10_fwd_sel  = s11_sel_next[pipe.s[10].side];
  assign s11_op_row      = op_row_s11;
  assign bm.s11_rotation = win_bucket_s11[WIN_BUCKET_W-1:0];
  assign bm.s11_op       = op_s11;
  assign bm.s11_set      = s11_set;
  assign bm.s11_clear    = s11_clear;

  gob_topn_update u_update (
      .row           (s11_op_row),
      .win_bucket    (win_bucket_s11),
      .tail_rank     (op_tail_rank_s11),
      .op_rank       (op_rank_s11),
      .lane_rank     (lane_rank_s11),
      .own_lane      (own_lane_s11),
      .op            (op_s11),
      .side          (pipe.s[11].side),
      .offset        (pipe.s[11].offset),
      .old_count     (level.old_level.count),
      .new_level     (level.new_level),
      .rank_bits     (bm.s11_rank_bits),
      .refill_valid  (refill_s11),
      .refill_rrow   (rrow_s11),
      .refill_lane   (lane_s11),
      .set_bit       (s11_set),
      .clear_bit     (s11_clear),
      .row_next      (s11_next),
      .tail_next     (s11_tail),
      .tail_rank_next(s11_tail_rank)
  );

  // Keep the rows written ahead of the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= '0;
    end else begin
      written_valid <= {written_valid[FWD_DEPTH-2:0], op_s11};
    end
  end

  always_ff @(posedge clk) begin
    written_book[0] <= pipe.s[11].book;
    written_side[0] <= pipe.s[11].side;
    written_row[0]  <= s11_next;
    written_tail[0] <= s11_tail;
    for (int unsigned age = 1; age < FWD_DEPTH; age++) begin
      written_book[age] <= written_book[age-1];
      written_side[age] <= written_side[age-1];
      written_row[age]  <= written_row[age-1];
      written_tail[age] <= written_tail[age-1];
    end
  end

  // Hold both sides before the slot for S12
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s12 <= 1'b0;
    end else begin
      op_s12 <= op_s11;
    end
  end

  always_ff @(posedge clk) begin
    pre_s12 <= shown_of(s11_op_row.cache, USED_W'(TOPN_LEVELS));
    for (int unsigned side = 0; side < SIDES; side++) begin
      kept_s12[side] <= shown_of(s11_row[side].cache, USED_W'(TOPN_LEVELS));
    end
  end

  // Take the changed side from its written row and the other side as it was
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      post_s12[side] = (op_s12 && pipe.s[12].side == 1'(side)) ?
          shown_of(written_row[0].cache, USED_W'(TOPN_LEVELS)) : kept_s12[side];
    end
  end

  // S12: write the side back, or zero during the walk
  assign ram_waddr = init_done ? pipe.s[12].book : walk_book;
  assign ram_wdata = init_done ? written_row[0] : '0;
  for (genvar side = 0; side < SIDES; side++) begin : g_write
    assign ram_we[side] = !init_done || (op_s12 && pipe.s[12].side == 1'(unsigned'(side)));
  end

  // Detect a change of the published levels
  assign changed = op_s12 && pre_s12 != post_s12[pipe.s[12].side];
  always_comb begin
    change_mask = '0;
    change_mask[pipe.s[12].side] = changed;
    if (bookst.state_changed_s12) begin
      change_mask = 2'b11;
    end
  end

  // Carry the first slot of a REPLACE to its second and publish once
  assign slot_s12 = pipe.s[12].valid && pipe.s[12].tracked && pipe.s[12].kind != SLOT_ENGINE;
  assign replace_first  = slot_s12 && pipe.s[12].kind == SLOT_EVENT
                       && pipe.s[12].evt.etype == EV_REPLACE;
  assign replace_second = slot_s12 && pipe.s[12].kind == SLOT_REPLACE_ADD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replace_mask <= '0;
    end else begin
      replace_mask <= replace_first ? change_mask : 2'b00;
    end
  end

  always_comb begin
    publish_mask = '0;
    if (slot_s12 && !replace_first && bookst.state_s12 != ST_BUILDING) begin
      publish_mask = change_mask | (replace_second ? replace_mask : 2'b00);
    end
  end

  // Fill both views
  for (genvar side = 0; side < SIDES; side++) begin : g_view
    gob_topn_view u_view (
        .cache(post_s12[side]),
        .side (1'(side)),
        .base (base_s12),
        .view (view.view[side])
    );
  end

  assign view.valid     = publish_mask != '0;
  assign view.side_mask = publish_mask;
  assign view.book      = pipe.s[12].book;
  assign view.locate    = pipe.s[12].evt.locate;
  assign view.state     = bookst.state_s12;
  assign view.seq       = pipe.s[12].evt.seq;
  assign view.timestamp = pipe.s[12].evt.timestamp;

  // One RAM per side. The second read port is not used, so its outputs stay open.
  for (genvar side = 0; side < SIDES; side++) begin : g_ram
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(NUM_BOOKS),
        .WIDTH(TOPN_ROW_W)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (ram_re[side]),
        .raddr (pipe.s[4].book),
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
