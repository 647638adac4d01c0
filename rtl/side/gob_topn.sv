// Top-N caches of both sides and change detection

module gob_topn
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
           gob_pipe_if.unit     pipe,
           gob_book_if.reader   book,
           gob_level_if.reader  level,
           gob_refill_if.topn   refill,
           gob_bookst_if.reader bookst,
           gob_view_if.topn     view,
           gob_win_if.side      win,
           gob_rc_if.side       rc,
           gob_stat_if.side     stat,
           gob_bm_if.topn       bm,
    output logic                init_done
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned LANES = LVL_PER_ROW;

  logic             [      BOOK_W-1:0] walk_book;

  // Recentering inputs
  gob_pulled_t      [ PULL_LEVELS-1:0] rc_merge_level;
  logic             [    OFFSET_W-1:0] rc_merge_from;
  logic                                rc_merge_held;
  logic                                rc_merge_fill;
  logic             [    LOCATE_W-1:0] rc_merge_locate;
  logic             [       SEQ_W-1:0] rc_merge_seq;
  logic             [        TS_W-1:0] rc_merge_timestamp;
  logic             [   WIN_POS_W-1:0] rc_wr_win_bucket;
  logic             [   WIN_TICKS-1:0] rc_wr_bitmap;

  logic             [       SIDES-1:0] ram_re;
  logic             [  TOPN_ROW_W-1:0] ram_rdata            [     SIDES];
  logic             [       SIDES-1:0] ram_we;
  logic             [      BOOK_W-1:0] ram_waddr;
  logic             [  TOPN_ROW_W-1:0] ram_wdata;

  logic             [     PRICE_W-1:0] base_s6;
  logic             [     PRICE_W-1:0] base_s7;
  logic             [     PRICE_W-1:0] base_s8;
  logic             [     PRICE_W-1:0] base_s9;
  logic             [     PRICE_W-1:0] base_s10;
  logic             [     PRICE_W-1:0] base_s11;
  logic             [     PRICE_W-1:0] base_s12;

  gob_topn_row_t                       rows_s7              [     SIDES];
  gob_topn_row_t                       rows_s8              [     SIDES];
  gob_topn_row_t                       rows_s9              [     SIDES];
  gob_topn_row_t                       rows_s10             [     SIDES];
  gob_topn_row_t                       rows_s11             [     SIDES];

  logic             [   FWD_DEPTH-1:0] written_valid;
  logic             [      BOOK_W-1:0] written_book         [ FWD_DEPTH];
  logic             [   FWD_DEPTH-1:0] written_side;
  logic             [   FWD_DEPTH-1:0] written_zero;
  gob_topn_row_t                       written_row          [ FWD_DEPTH];
  logic             [    OFFSET_W-1:0] written_tail         [ FWD_DEPTH];
  logic             [    OFFSET_W-1:0] s11_tail;
  gob_tail_pos_t                       s11_tail_pos;
  logic                                s11_in_far;

  logic             [      S6_FWD-1:0] s6_sel_next          [     SIDES];
  logic             [      S6_FWD-1:0] s6_sel               [     SIDES];
  logic             [   FWD_DEPTH-1:0] s11_sel_next         [     SIDES];
  gob_topn_row_t                       ram_row              [     SIDES];
  logic                                refill_s11;
  logic             [  LVL_RROW_W-1:0] rrow_s10;
  logic             [  LVL_RROW_W-1:0] rrow_s11;
  gob_level_t                          lane_s11             [     LANES];

  logic                                op_s11;
  logic                                op_slot_s11;
  logic             [       SIDES-1:0] s11_last;
  gob_topn_row_t                       op_row_s11;
  gob_tail_pos_t                       op_tail_pos_s11;
  logic             [  TOPN_CACHE-1:0] op_live_s11;
  logic             [    OFFSET_W-1:0] op_tail_s11;
  logic             [WIN_BUCKET_W-1:0] s10_rotation;
  logic                                s10_far;
  logic             [      RING_W-1:0] op_rank_s11;
  gob_topn_row_t                       s11_op_row;
  gob_topn_row_t                       s11_row              [     SIDES];
  gob_topn_row_t                       s11_next;
  logic                                s11_set;
  logic                                s11_clear;
  logic                                eng_s11;
  logic                                zero_s11;
  logic                                row_s11_op;
  logic                                merge_s11;
  logic             [WIN_BUCKET_W-1:0] s11_rotation;

  logic                                op_s12;
  logic                                row_s12;
  logic                                we_s12;
  logic                                zero_s12;
  logic                                merge_s12;
  logic             [      BOOK_W-1:0] book_s12;
  logic                                side_s12;
  gob_topn_row_t                       row_built_s12;
  gob_cache_entry_t                    held_next_entry      [TOPN_CACHE];
  logic             [      RING_W-1:0] held_next_rank       [TOPN_CACHE];
  logic             [      USED_W-1:0] held_next_count;
  logic                                fill_s12;
  logic                                held_from_ahead_s12;
  logic                                s11_far;
  logic                                loop_tail_valid_s12;
  gob_tail_pos_t                       loop_tail_pos_s12;
  gob_tail_pos_t                       written_tail_pos_one;
  logic                                held_tail_valid_s12;
  gob_tail_pos_t                       held_tail_pos_s12;
  gob_topn_row_t                       row_filled_s12;
  gob_tail_pos_t                       tail_pos_filled_s12;
  logic             [    OFFSET_W-1:0] tail_filled_s12;
  logic             [    OFFSET_W-1:0] fwd_tail             [ FWD_DEPTH];
  gob_topn_row_t                       row_out_s12;
  logic                                owed_s12;
  gob_topn_row_t                       fwd_row              [ FWD_DEPTH];
  gob_topn_row_t                       kept_row_s12         [     SIDES];
  logic             [     TOTAL_W-1:0] kept_total_s12       [     SIDES];
  gob_shown_t                          post_s12             [     SIDES];
  logic             [             1:0] hold_mask;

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
        if (written_valid[age-2] && written_book[age-2] == slot_book(
                pipe.s[5]
            ) && (written_side[age-2] == 1'(side) || written_zero[age-2])) begin
          s6_sel_next[side] = S6_FWD'(1'b1) << age;
        end
      end
      if (row_s11_op && slot_book(
              pipe.s[11]
          ) == slot_book(
              pipe.s[5]
          ) && (slot_side(
              pipe.s[11]
          ) == 1'(side) || zero_s11)) begin
        s6_sel_next[side] = S6_FWD'(2);
      end
    end
  end

  // Pick the newest written row at S10 for the S11 slot, and mark the one written just before
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s11_sel_next[side] = '0;
      for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
        if (written_valid[age-1] && written_book[age-1] == slot_book(
                pipe.s[10]
            ) && (written_side[age-1] == 1'(side) || written_zero[age-1])) begin
          s11_sel_next[side] = FWD_DEPTH'(1'b1) << age;
        end
      end
      if (row_s11_op && slot_book(
              pipe.s[11]
          ) == slot_book(
              pipe.s[10]
          ) && (slot_side(
              pipe.s[11]
          ) == 1'(side) || zero_s11)) begin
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

  for (genvar side = 0; side < SIDES; side++) begin : g_ram_row
    assign ram_row[side] = ram_rdata[side];
  end

  // Refill row of the slot, predicted at S7, read at S8 and patched at S10
  gob_topn_refill #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_refill (
      .clk               (clk),
      .rst_n             (rst_n),
      .pipe              (pipe),
      .level             (level),
      .refill            (refill),
      .ram_row           (ram_row),
      .s6_sel            (s6_sel),
      .fwd_row           (fwd_row),
      .fwd_tail          (fwd_tail),
      .row_built_s12     (row_built_s12),
      .loop_row          (written_row[0]),
      .loop_tail         (written_tail[0]),
      .row_s11_op        (row_s11_op),
      .zero_s11          (zero_s11),
      .op_s11            (op_s11),
      .s11_in_far        (s11_in_far),
      .s11_used_next     (s11_next.cache.used),
      .s11_tail_pos      (s11_tail_pos),
      .s6_fwd_sel        (bm.s6_fwd_sel),
      .s6_search_rotation(bm.s6_rotation),
      .s6_from_valid     (bm.s6_from_valid),
      .s6_from_rank      (bm.s6_from_rank),
      .s7_from_valid     (bm.s7_from_valid),
      .s7_from_rank      (bm.s7_from_rank),
      .s7_found          (bm.s7_found),
      .s7_rrow           (bm.s7_rrow),
      .s7_running        (bm.s7_running),
      .s7_own_set        (bm.s7_own_set),
      .rd_level          (win.rd_level),
      .rd_far            (win.rd_far),
      .rrow_s10          (rrow_s10),
      .refill_s11        (refill_s11),
      .rrow_s11          (rrow_s11),
      .lane_s11          (lane_s11)
  );

  // S10: take the newest written rows of both sides for the S11 slot
  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      rows_s11[side] <= rows_s10[side];
      for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
        if (s11_sel_next[side][age]) begin
          rows_s11[side] <= fwd_row[age-1];
        end
      end
    end
  end

  // Cache loop of the S11 slot
  gob_topn_loop #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_loop (
      .clk            (clk),
      .pipe           (pipe),
      .level          (level),
      .rows_s10       (rows_s10),
      .s11_sel_next   (s11_sel_next),
      .fwd_row        (fwd_row),
      .fwd_tail       (fwd_tail),
      .rrow_s10       (rrow_s10),
      .base_s11       (base_s11),
      .op_s11         (op_s11),
      .merge_s11      (merge_s11),
      .zero_s11       (zero_s11),
      .refill_s11     (refill_s11),
      .rrow_s11       (rrow_s11),
      .lane_s11       (lane_s11),
      .pre_rank_bits  (bm.s11_pre_rank_bits),
      .refill_bits    (bm.s11_refill_bits),
      .rc_merge_level (rc_merge_level),
      .rc_merge_from  (rc_merge_from),
      .pick_far       (win.pick_far),
      .s10_rotation   (s10_rotation),
      .s10_far        (s10_far),
      .s11_rotation   (s11_rotation),
      .op_row_s11     (op_row_s11),
      .op_live_s11    (op_live_s11),
      .op_tail_s11    (op_tail_s11),
      .op_tail_pos_s11(op_tail_pos_s11),
      .op_rank_s11    (op_rank_s11),
      .s11_in_far     (s11_in_far),
      .s11_set        (s11_set),
      .s11_clear      (s11_clear),
      .s11_next       (s11_next),
      .s11_tail       (s11_tail),
      .s11_tail_pos   (s11_tail_pos)
  );

  // Take the newest state of both sides at S11, for level operations and engine rows. The slot
  // kinds are registered at S10, so that the loop does not start at the pipeline's port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_slot_s11 <= 1'b0;
      eng_s11     <= 1'b0;
      merge_s11   <= 1'b0;
      zero_s11    <= 1'b0;
    end else begin
      op_slot_s11 <= pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid
                  && pipe.s[10].kind != SLOT_ENGINE;
      eng_s11 <= row_engine(pipe.s[10]);
      merge_s11 <= FAR_LEVELS && row_engine(pipe.s[10]) && pipe.s[10].eng.pull_merge;
      zero_s11 <= row_engine(pipe.s[10]) && pipe.s[10].eng.side_zero;
    end
  end

  assign op_s11 = op_slot_s11 && level.valid;
  assign row_s11_op = op_s11 || eng_s11;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s11_row[side] = s11_last[side] ? written_row[0] : rows_s11[side];
    end
  end

  assign bm.s10_fwd_sel = s11_sel_next[slot_side(pipe.s[10])];
  assign bm.s10_rotation = s10_rotation;
  assign bm.s10_rrow = rrow_s10;
  assign s11_op_row = op_row_s11;
  assign bm.s11_rotation = s11_rotation;
  assign bm.s11_op = row_s11_op;
  assign bm.s11_zero = zero_s11;
  assign bm.s11_set = s11_set;
  assign bm.s11_clear = s11_clear;
  assign win.in_far = op_s11 && s11_in_far;

  // Start the S12 search from the tail of the cache that the slot carries: the filled row of the
  // slot right ahead when it wrote the same side, and the row the loop started from otherwise.
  // A pull merge carries that filled row as a level operation does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_from_ahead_s12 <= 1'b0;
    end else begin
      held_from_ahead_s12 <= (op_s11 || merge_s11) && s11_last[slot_side(pipe.s[11])];
    end
  end

  always_ff @(posedge clk) begin
    s11_far              <= s10_far;
    loop_tail_valid_s12  <= op_live_s11[0];
    loop_tail_pos_s12    <= op_tail_pos_s11;
    written_tail_pos_one <= tail_pos_filled_s12;
  end

  assign held_tail_valid_s12 = held_from_ahead_s12 ? written_row[1].cache.used != '0
                                                   : loop_tail_valid_s12;
  assign held_tail_pos_s12 = held_from_ahead_s12 ? written_tail_pos_one : loop_tail_pos_s12;

  // Keep the refill rows of the last slots, and find the levels past the tail that they show.
  // This runs at S12 from registered inputs, beside the carry and ahead of the fill.
  gob_topn_held #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .next_slot    (pipe.s[11]),
      .next_rrow    (rrow_s11),
      .next_rotation(s11_rotation),
      .next_far     (s11_far),
      .refill_valid (refill_s11),
      .refill_rrow  (rrow_s11),
      .refill_lane  (lane_s11),
      .level_valid  (level.valid),
      .old_count    (level.old_level.count),
      .new_level    (level.new_level),
      .win_bucket   (s11_op_row.win_bucket),
      .total        (s11_op_row.total),
      .tail_valid   (held_tail_valid_s12),
      .tail_pos     (held_tail_pos_s12),
      .pre_rank_bits(bm.s11_pre_rank_bits),
      .own_rank     (op_rank_s11),
      .next_entry   (held_next_entry),
      .next_rank    (held_next_rank),
      .next_count   (held_next_count)
  );

  // Keep the rows written ahead of the RAM. An engine's window write enters the record at age 1,
  // once S12 has written it. A zeroing slot writes both sides, so it stands for both, and the
  // S11 loop zeroes its row at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= '0;
    end else begin
      written_valid <= {written_valid[FWD_DEPTH-2:0], row_s11_op};
    end
  end

  always_ff @(posedge clk) begin
    written_zero <= {written_zero[FWD_DEPTH-2:0], zero_s11};
  end

  always_ff @(posedge clk) begin
    written_book[0] <= slot_book(pipe.s[11]);
    written_side[0] <= slot_side(pipe.s[11]);
    written_row[0]  <= s11_next;
    written_tail[0] <= s11_tail;
    written_book[1] <= written_book[0];
    written_side[1] <= written_side[0];
    written_row[1]  <= row_out_s12;
    written_tail[1] <= tail_filled_s12;
    for (int unsigned age = 2; age < FWD_DEPTH; age++) begin
      written_book[age] <= written_book[age-1];
      written_side[age] <= written_side[age-1];
      written_row[age]  <= written_row[age-1];
      written_tail[age] <= written_tail[age-1];
    end
  end

  // Rows written ahead of the RAM, the newest as S12 writes it
  always_comb begin
    fwd_row[0]  = row_out_s12;
    fwd_tail[0] = tail_filled_s12;
    for (int unsigned age = 1; age < FWD_DEPTH; age++) begin
      fwd_row[age]  = written_row[age];
      fwd_tail[age] = written_tail[age];
    end
  end

  // Fill, change detection, far decisions and views
  gob_topn_publish #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) u_publish (
      .clk                (clk),
      .rst_n              (rst_n),
      .pipe               (pipe),
      .bookst             (bookst),
      .view               (view),
      .stat               (stat),
      .op_s11             (op_s11),
      .eng_s11            (eng_s11),
      .merge_s11          (merge_s11),
      .row_s11_op         (row_s11_op),
      .op_row_s11         (s11_op_row),
      .s11_tail_pos       (s11_tail_pos),
      .s11_last           (s11_last),
      .s11_row            (s11_row),
      .loop_row           (written_row[0]),
      .loop_tail          (written_tail[0]),
      .ahead_row          (written_row[1]),
      .level_old_count    (level.old_level.count),
      .level_new          (level.new_level),
      .level_refused      (level.far_full),
      .base_s12           (base_s12),
      .rc_merge_level     (rc_merge_level),
      .rc_merge_fill      (rc_merge_fill),
      .rc_merge_held      (rc_merge_held),
      .rc_merge_locate    (rc_merge_locate),
      .rc_merge_seq       (rc_merge_seq),
      .rc_merge_timestamp (rc_merge_timestamp),
      .rc_wr_win_bucket   (rc_wr_win_bucket),
      .rc_wr_bitmap       (rc_wr_bitmap),
      .held_next_entry    (held_next_entry),
      .held_next_rank     (held_next_rank),
      .held_next_count    (held_next_count),
      .pre_buckets        (bm.s12_pre_buckets),
      .post_buckets       (bm.s12_post_buckets),
      .rank_bits          (bm.s12_rank_bits),
      .op_s12             (op_s12),
      .row_s12            (row_s12),
      .we_s12             (we_s12),
      .zero_s12           (zero_s12),
      .merge_s12          (merge_s12),
      .book_s12           (book_s12),
      .side_s12           (side_s12),
      .row_built_s12      (row_built_s12),
      .fill_s12           (fill_s12),
      .row_filled_s12     (row_filled_s12),
      .tail_pos_filled_s12(tail_pos_filled_s12),
      .tail_filled_s12    (tail_filled_s12),
      .row_out_s12        (row_out_s12),
      .owed_s12           (owed_s12),
      .kept_row_s12       (kept_row_s12),
      .kept_total_s12     (kept_total_s12),
      .post_s12           (post_s12),
      .hold_mask          (hold_mask),
      .trig               (rc.trig),
      .trig_jump          (rc.trig_jump),
      .pull_req           (rc.pull_req),
      .pull_side          (rc.pull_side),
      .pull_from          (rc.pull_from),
      .pull_wait          (rc.pull_wait),
      .pull_second_req    (rc.pull_second_req),
      .pull_second_from   (rc.pull_second_from),
      .pull_published     (rc.pull_published)
  );

  assign rc.trig_book = book_s12;
  assign rc.trig_side = side_s12;
  assign rc.pull_book = book_s12;

  // Take merges and window writes where the recentering engines are built
  if (FAR_LEVELS) begin : g_rc_inputs
    assign rc_merge_level     = rc.merge_level;
    assign rc_merge_from      = rc.merge_from;
    assign rc_merge_held      = rc.merge_held;
    assign rc_merge_fill      = rc.merge_fill;
    assign rc_merge_locate    = rc.merge_locate;
    assign rc_merge_seq       = rc.merge_seq;
    assign rc_merge_timestamp = rc.merge_timestamp;
    assign rc_wr_win_bucket   = rc.wr_win_bucket;
    assign rc_wr_bitmap       = rc.wr_bitmap[WIN_TICKS-1:0];
  end else begin : g_no_rc_inputs
    assign rc_merge_level     = '0;
    assign rc_merge_from      = '0;
    assign rc_merge_held      = 1'b0;
    assign rc_merge_fill      = 1'b0;
    assign rc_merge_locate    = '0;
    assign rc_merge_seq       = '0;
    assign rc_merge_timestamp = '0;
    assign rc_wr_win_bucket   = '0;
    assign rc_wr_bitmap       = '0;
  end

  // Window writes and clears of the S12 slot
  assign bm.s12_we   = we_s12;
  assign bm.s12_zero = zero_s12;
  assign bm.s12_bits = rc_wr_bitmap;

  // S12: write the side back, or zero during the walk; a CLEAR zeroes both sides
  assign ram_waddr   = init_done ? book_s12 : walk_book;
  assign ram_wdata   = init_done ? row_out_s12 : '0;
  for (genvar side = 0; side < SIDES; side++) begin : g_write
    assign ram_we[side] = !init_done || (row_s12 && (side_s12 == 1'(unsigned'(side)) || zero_s12));
  end

  // Present both sides of an engine's book at S6
  assign rc.st_valid = pipe.s[6].valid && pipe.s[6].kind == SLOT_ENGINE && pipe.s[6].eng.side_re;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      rc.st_win_bucket[side] = ram_row[side].win_bucket;
      rc.st_bitmap[side] = '0;
      rc.st_bitmap[side][WIN_TICKS-1:0] = bm.s6_bits[side];
      for (int unsigned word = 0; word < BM_WORDS; word++) begin
        rc.st_bitmap[side][WIN_TICKS+word] = |bm.s6_bits[side][word*BM_WORD_W+:BM_WORD_W];
      end
      rc.st_best_valid[side] = best_known_of(ram_row[side]);
      rc.st_best[side] = ram_row[side].cache.entry[0].offset;

      // Name the last cached far level above the window as the tail while places are reserved,
      // because the window write cuts the cache back to it
      rc.st_tail_valid[side] = showable_of(ram_row[side]) != '0;
      rc.st_tail[side] = pull_point_of(ram_row[side], 1'(side));
    end
  end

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
