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
  localparam int unsigned PATCHES = 3;

  // Level written by a slot in S11 and still missing from a refill row
  typedef struct packed {
    logic                valid;
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          value;
  } level_note_t;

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
  logic             [  TOPN_ROW_W-1:0] ram_rdata           [     SIDES];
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

  gob_topn_row_t                       rows_s7             [     SIDES];
  gob_topn_row_t                       rows_s8             [     SIDES];
  gob_topn_row_t                       rows_s9             [     SIDES];
  gob_topn_row_t                       rows_s10            [     SIDES];
  gob_topn_row_t                       rows_s11            [     SIDES];

  logic             [   FWD_DEPTH-1:0] written_valid;
  logic             [      BOOK_W-1:0] written_book        [ FWD_DEPTH];
  logic             [   FWD_DEPTH-1:0] written_side;
  logic             [   FWD_DEPTH-1:0] written_zero;
  gob_topn_row_t                       written_row         [ FWD_DEPTH];
  logic             [    OFFSET_W-1:0] written_tail        [ FWD_DEPTH];
  logic             [    OFFSET_W-1:0] s11_tail;
  gob_tail_pos_t                       s11_tail_pos;
  logic             [    BUCKET_W-1:0] s11_win_next;
  logic                                s11_in_far;

  logic             [      S6_FWD-1:0] s6_sel_next         [     SIDES];
  logic             [      S6_FWD-1:0] s6_sel              [     SIDES];
  logic             [   FWD_DEPTH-1:0] s11_sel_next        [     SIDES];
  gob_topn_row_t                       ram_row             [     SIDES];
  logic             [      USED_W-1:0] s6_used;
  logic             [    OFFSET_W-1:0] s6_tail;
  gob_cache_t                          s6_cache;
  gob_cache_t                          s7_cache;
  logic             [    BUCKET_W-1:0] s6_win;
  logic             [     TOTAL_W-1:0] s6_total;
  gob_tail_pos_t                       s6_tail_pos;
  logic             [WIN_BUCKET_W-1:0] s6_rotation;
  logic                                s6_last_older;
  logic                                s6_s10_older;
  logic             [      USED_W-1:0] s7_used;
  logic             [WIN_BUCKET_W-1:0] s7_rotation;
  logic             [      RING_W-1:0] s7_tail;
  logic             [    BUCKET_W-1:0] s7_win;
  logic             [     TOTAL_W-1:0] s7_total;
  logic             [    BUCKET_W-1:0] s7_known_win;
  logic             [     TOTAL_W-1:0] s7_known_total;
  logic                                s7_may_place;
  logic                                s7_last_older;
  logic                                s7_s11_older;
  logic                                op_s7;
  logic             [       OLDER-1:0] s7_older;
  logic             [       OLDER-1:0] s7_removal;
  logic             [       OLDER-1:0] s7_adding;
  logic             [    OFFSET_W-1:0] s7_own_offset       [     OLDER];
  logic             [       OLDER-1:0] s7_older_refill;
  logic             [  LVL_RROW_W-1:0] s7_older_rrow       [     OLDER];
  logic                                s7_want;
  logic                                s7_own_row;
  logic             [  LVL_RROW_W-1:0] s7_want_rrow;
  logic             [      RING_W-1:0] written_tail_rank;
  logic             [             1:0] s7_want_source;
  logic             [  LVL_RROW_W-1:0] s7_want_rrow_source [         2];
  logic                                refill_req_s8;
  logic                                refill_pred_s8;
  logic                                merge_s7;
  logic                                refill_merge_s8;
  logic                                written_tail_open;
  logic             [  LVL_RROW_W-1:0] pred_rrow_s8;
  logic             [  LVL_RROW_W-1:0] own_rrow_s8;
  logic                                refill_side_s8;
  logic             [      BOOK_W-1:0] refill_book_s8;
  logic             [  LVL_RROW_W-1:0] refill_rrow_s8;
  logic                                refill_s9;
  logic                                refill_s10;
  logic                                refill_s11;
  logic             [  LVL_RROW_W-1:0] rrow_s9;
  logic             [  LVL_RROW_W-1:0] rrow_s10;
  logic             [  LVL_RROW_W-1:0] rrow_s11;
  logic             [      BOOK_W-1:0] book_s10;
  logic                                side_s10;
  gob_level_t                          lane_s10            [     LANES];
  gob_level_t                          lane_s11            [     LANES];
  level_note_t                         note                [   PATCHES];
  level_note_t                         note_s12;
  level_note_t                         note_s13;

  logic                                op_s11;
  logic             [       SIDES-1:0] s11_last;
  gob_topn_row_t                       op_row_s11;
  gob_tail_pos_t                       op_tail_pos_s11;
  logic             [  TOPN_CACHE-1:0] op_live_s11;
  logic             [    OFFSET_W-1:0] op_tail_s11;
  logic             [  TOPN_CACHE-1:0] s11_live;
  logic             [    OFFSET_W-1:0] s10_tail;
  logic             [    BUCKET_W-1:0] s10_win;
  logic             [    BUCKET_W-1:0] s10_pick_win;
  logic             [WIN_BUCKET_W-1:0] s10_rotation;
  gob_tail_pos_t                       op_pos_s11;
  gob_tail_pos_t                       op_place_pos_s11;
  logic             [      RING_W-1:0] lane_rank_s11       [     LANES];
  logic             [       LANES-1:0] own_lane_s11;
  gob_topn_row_t                       s11_op_row;
  gob_topn_row_t                       s11_row             [     SIDES];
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
  logic                                release_s12;
  gob_pulled_t      [ PULL_LEVELS-1:0] release_level_s12;
  gob_cache_entry_t                    release_entry       [TOPN_CACHE];
  logic             [      RING_W-1:0] release_rank        [TOPN_CACHE];
  logic             [      USED_W-1:0] release_count;
  gob_tail_pos_t                       release_tail_pos;
  gob_cache_entry_t                    fill_entry          [TOPN_CACHE];
  logic             [      RING_W-1:0] fill_rank           [TOPN_CACHE];
  logic             [      USED_W-1:0] fill_count;
  gob_tail_pos_t                       fill_tail_pos;
  logic                                held_s12;
  logic             [    LOCATE_W-1:0] merge_locate_s12;
  logic             [       SEQ_W-1:0] merge_seq_s12;
  logic             [        TS_W-1:0] merge_timestamp_s12;
  logic             [      BOOK_W-1:0] book_s12;
  logic                                side_s12;
  logic             [    BUCKET_W-1:0] pre_win_s12;
  logic             [     TOTAL_W-1:0] pre_far_s12;
  logic                                pre_best_valid_s12;
  logic             [    OFFSET_W-1:0] pre_best_s12;
  gob_topn_row_t                       row_built_s12;
  gob_cache_entry_t                    held_next_entry     [TOPN_CACHE];
  logic             [      RING_W-1:0] held_next_rank      [TOPN_CACHE];
  logic             [      USED_W-1:0] held_next_count;
  logic                                fill_s12;
  gob_topn_row_t                       row_filled_s12;
  gob_tail_pos_t                       tail_pos_filled_s12;
  logic             [    OFFSET_W-1:0] tail_filled_s12;
  logic             [    OFFSET_W-1:0] fwd_tail            [ FWD_DEPTH];
  gob_topn_row_t                       row_out_s12;
  logic                                own_last_s12;
  logic                                owed_last;
  logic                                owed_s12;
  logic                                owed_next;
  gob_tail_pos_t                       tail_pos_s12;
  gob_topn_row_t                       fwd_row             [ FWD_DEPTH];
  logic             [     TOTAL_W-1:0] window_levels_s12;
  gob_topn_row_t                       kept_reg_s12        [     SIDES];
  logic             [       SIDES-1:0] kept_last_s12;
  gob_topn_row_t                       kept_row_s12        [     SIDES];
  logic             [     TOTAL_W-1:0] kept_total_s12      [     SIDES];
  logic             [    OFFSET_W-1:0] kept_tail_s12       [     SIDES];
  gob_shown_t                          pre_s12;
  gob_shown_t                          kept_s12            [     SIDES];
  gob_shown_t                          post_s12            [     SIDES];
  logic                                changed;
  logic             [             1:0] change_mask;
  logic             [             1:0] publish_pre;
  logic             [             1:0] publish_mask;
  logic             [             1:0] hold_mask;
  logic             [      USED_W-1:0] kept_used_s12       [     SIDES];
  logic             [             1:0] replace_mask;
  logic                                slot_s12;
  logic                                replace_first;
  logic                                replace_second;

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

  // S6: take the newest written row of the slot's side. The row in S12 is taken before its fill,
  // which would otherwise lead the S6 search, so the search may start from a shorter cache.
  // The S11 loop of the slot still starts from the filled row.
  for (genvar side = 0; side < SIDES; side++) begin : g_ram_row
    assign ram_row[side] = ram_rdata[side];
  end

  always_comb begin
    s6_used  = ram_row[slot_side(pipe.s[6])].cache.used;
    s6_cache = ram_row[slot_side(pipe.s[6])].cache;
    s6_win   = ram_row[slot_side(pipe.s[6])].win_bucket;
    s6_total = ram_row[slot_side(pipe.s[6])].total;
    s6_tail  = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == ram_row[slot_side(pipe.s[6])].cache.used) begin
        s6_tail = ram_row[slot_side(pipe.s[6])].cache.entry[k].offset;
      end
    end
    for (int age = S6_FWD - 1; age >= 2; age--) begin
      if (s6_sel[slot_side(pipe.s[6])][age]) begin
        s6_used  = fwd_row[age-1].cache.used;
        s6_cache = fwd_row[age-1].cache;
        s6_win   = fwd_row[age-1].win_bucket;
        s6_total = fwd_row[age-1].total;
        s6_tail  = fwd_tail[age-1];
      end
    end
    if (s6_sel[slot_side(pipe.s[6])][1]) begin
      s6_used  = row_built_s12.cache.used;
      s6_cache = row_built_s12.cache;
      s6_win   = row_built_s12.win_bucket;
      s6_total = row_built_s12.total;
      s6_tail  = written_tail[0];
    end
  end

  // Search from the tail, from the window's start past a tail above it, and nowhere past a
  // tail below it
  assign s6_rotation = s6_win[WIN_BUCKET_W-1:0];
  assign s6_tail_pos = pos_of(s6_tail, s6_win, slot_side(pipe.s[6]));
  assign bm.s6_fwd_sel = s6_sel[slot_side(pipe.s[6])];
  assign bm.s6_rotation = s6_rotation;
  assign bm.s6_from_valid = s6_used != '0 && !s6_tail_pos.above;
  assign bm.s6_from_rank = s6_tail_pos.below ? '1 : s6_tail_pos.rank;

  // Mark the slot that writes the row of the next cycle, and the older slot of the side whose
  // level operation is exact by S7
  assign s6_last_older = row_s11_op && slot_book(
      pipe.s[11]
  ) == slot_book(
      pipe.s[6]
  ) && (slot_side(
      pipe.s[11]
  ) == slot_side(
      pipe.s[6]
  ) || zero_s11);
  assign s6_s10_older = pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid
                     && pipe.s[10].kind != SLOT_ENGINE && pipe.s[10].book == pipe.s[6].book
                     && pipe.s[10].side == pipe.s[6].side;

  always_ff @(posedge clk) begin
    s7_used     <= s6_used;
    s7_cache    <= s6_cache;
    s7_rotation <= s6_rotation;
    s7_tail     <= s6_tail[RING_W-1:0];
    s7_win      <= s6_win;
    s7_total    <= s6_total;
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

  assign s7_older_refill  = {refill_pred_s8, refill_s9, refill_s10, refill_s11};
  assign s7_older_rrow[0] = rrow_s11;
  assign s7_older_rrow[1] = rrow_s10;
  assign s7_older_rrow[2] = rrow_s9;
  assign s7_older_rrow[3] = pred_rrow_s8;

  // Search the row written in the last cycle from its own tail, and from the window's start past
  // an empty cache or a tail above the window
  always_ff @(posedge clk) begin
    written_tail_rank <= s11_tail_pos.below ? '1 : s11_tail_pos.rank;
    written_tail_open <= s11_tail_pos.above || s11_next.cache.used == '0;
  end

  assign bm.s7_from_rank  = written_tail_rank;
  assign bm.s7_from_valid = !written_tail_open;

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
        .cache       ((source == 0) ? s7_cache : written_row[0].cache),
        .rotation    (s7_rotation),
        .tail_offset ((source == 0) ? s7_tail : written_tail[0][RING_W-1:0]),
        .found       (bm.s7_found[source]),
        .rrow        (bm.s7_rrow[source]),
        .running     (bm.s7_running[source]),
        .want        (s7_want_source[source]),
        .want_rrow   (s7_want_rrow_source[source])
    );
  end

  assign s7_want      = s7_last_older ? s7_want_source[1] : s7_want_source[0];
  assign s7_want_rrow = s7_last_older ? s7_want_rrow_source[1] : s7_want_rrow_source[0];

  // Read the slot's own row when nothing else follows the tail, so that a new window level
  // behind the far levels of a partial cache is appended there. The choice is made at S8 to
  // keep it off the prediction's path, and the prediction of later slots sees only predicted
  // rows.
  assign s7_own_row   = FAR_LEVELS && pipe.s[7].lvl_add && pipe.s[7].lvl_cnt && !win.rd_far;

  // Read the row of the first level past the tail for a pull merge, which appends it when
  // window levels follow the tail
  assign merge_s7     = FAR_LEVELS && row_engine(pipe.s[7]) && pipe.s[7].eng.pull_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_req_s8   <= 1'b0;
      refill_pred_s8  <= 1'b0;
      refill_merge_s8 <= 1'b0;
    end else begin
      refill_req_s8   <= (op_s7 && (s7_want || s7_own_row))
                      || (merge_s7 && bm.s7_found[s7_last_older][0]);
      refill_pred_s8 <= op_s7 && s7_want;
      refill_merge_s8 <= merge_s7;
    end
  end

  // Choose the stores that the S7 level is read from. While the side is empty, or may be
  // emptied and placed again by the older slots in flight, the window is not known yet.
  assign s7_known_win   = s7_last_older ? written_row[0].win_bucket : s7_win;
  assign s7_known_total = s7_last_older ? written_row[0].total : s7_total;
  assign s7_may_place   = s7_known_total == '0 || (s7_known_total <= TOTAL_W'(OLDER) && |s7_older);

  always_comb begin
    win.rd_level = 1'b1;
    win.rd_far   = 1'b0;
    if (FAR_LEVELS) begin
      win.rd_level = s7_may_place || in_window(pipe.s[7].offset, s7_known_win);
      win.rd_far   = s7_may_place || !in_window(pipe.s[7].offset, s7_known_win);
    end
  end

  always_ff @(posedge clk) begin
    refill_side_s8 <= slot_side(pipe.s[7]);
    refill_book_s8 <= slot_book(pipe.s[7]);
    pred_rrow_s8   <= merge_s7 ? bm.s7_rrow[s7_last_older][0] : s7_want_rrow;
    own_rrow_s8    <= pipe.s[7].offset[RING_W-1:LVL_SLOT_W];
  end

  assign refill_rrow_s8 = (refill_pred_s8 || refill_merge_s8) ? pred_rrow_s8 : own_rrow_s8;

  assign refill.req = refill_req_s8;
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
          rows_s11[side] <= fwd_row[age-1];
        end
      end
    end
  end

  // Load the slot's own side with the loop result when the slot just ahead wrote it, so that
  // the loop starts from a register and not from a wide late select
  always_comb begin
    s10_tail = '0;
    s10_win  = rows_s10[slot_side(pipe.s[10])].win_bucket;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == rows_s10[slot_side(pipe.s[10])].cache.used) begin
        s10_tail = rows_s10[slot_side(pipe.s[10])].cache.entry[k].offset;
      end
    end
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (s11_sel_next[slot_side(pipe.s[10])][age]) begin
        s10_tail = fwd_tail[age-1];
        s10_win  = fwd_row[age-1].win_bucket;
      end
    end
    s10_pick_win = s10_win;
    if (s11_sel_next[slot_side(pipe.s[10])][0]) begin
      s10_win      = s11_win_next;
      s10_pick_win = s11_op_row.win_bucket;
    end
  end

  // Pick the store of a level read from both. The slot in S11 moves the window only when it
  // places it on an empty side, and then both stores hold zero for this level, so the window
  // from before it will do and the S11 loop stays off this path.
  assign win.pick_far = FAR_LEVELS && !in_window(pipe.s[10].offset, s10_pick_win);

  // Rank the slot's level and the refill lanes one stage early, in the window the slot will
  // see and in the window its level would place
  assign s10_rotation = s10_win[WIN_BUCKET_W-1:0];

  always_ff @(posedge clk) begin
    op_pos_s11 <= pos_of(pipe.s[10].offset, s10_win, pipe.s[10].side);
    op_place_pos_s11 <= pos_of(
        pipe.s[10].offset, placed_window(pipe.s[10].offset, pipe.s[10].side), pipe.s[10].side
    );
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_rank_s11[lane] <= rank_of_ring(
          {rrow_s10, LVL_SLOT_W'(lane)}, s10_rotation, slot_side(pipe.s[10])
      );
      own_lane_s11[lane] <= pipe.s[10].offset[RING_W-1:0] == {rrow_s10, LVL_SLOT_W'(lane)};
    end
  end

  // Keep the row's tail and its entries in use beside it, so that the loop decodes no count
  always_ff @(posedge clk) begin
    op_row_s11 <= rows_s10[slot_side(pipe.s[10])];
    op_live_s11 <= live_of(rows_s10[slot_side(pipe.s[10])].cache.used);
    op_tail_s11 <= s10_tail;
    op_tail_pos_s11 <= pos_of(s10_tail, s10_win, slot_side(pipe.s[10]));
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (s11_sel_next[slot_side(pipe.s[10])][age]) begin
        op_row_s11  <= fwd_row[age-1];
        op_live_s11 <= live_of(fwd_row[age-1].cache.used);
      end
    end
    if (s11_sel_next[slot_side(pipe.s[10])][0]) begin
      op_row_s11      <= s11_next;
      op_live_s11     <= s11_live;
      op_tail_s11     <= s11_tail;
      op_tail_pos_s11 <= s11_tail_pos;
    end
  end

  // S10: patch the refill row with the three window levels written since its read
  assign note[0] = note_s13;
  assign note[1] = note_s12;
  always_comb begin
    note[2].valid  = op_s11 && !s11_in_far;
    note[2].book   = pipe.s[11].book;
    note[2].side   = pipe.s[11].side;
    note[2].offset = pipe.s[11].offset;
    note[2].value  = level.new_level;
  end

  assign book_s10 = slot_book(pipe.s[10]);
  assign side_s10 = slot_side(pipe.s[10]);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_s10[lane] = refill.data[lane*LEVEL_W+:LEVEL_W];
    end
    for (int unsigned patch = 0; patch < PATCHES; patch++) begin
      if (note[patch].valid && note[patch].book == book_s10 && note[patch].side == side_s10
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

  // Take the newest state of both sides at S11, for level operations and engine rows
  assign op_s11 = pipe.s[11].valid && pipe.s[11].tracked && pipe.s[11].lvl_valid
               && pipe.s[11].kind != SLOT_ENGINE && level.valid;
  assign eng_s11 = row_engine(pipe.s[11]);
  assign row_s11_op = op_s11 || eng_s11;
  assign merge_s11 = FAR_LEVELS && eng_s11 && pipe.s[11].eng.pull_merge;
  assign zero_s11 = eng_s11 && pipe.s[11].eng.side_zero;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      s11_row[side] = s11_last[side] ? written_row[0] : rows_s11[side];
    end
  end

  // Apply the slot's level to its side; only the old count matters to the cache. The bitmap is
  // ranked in the window that the level would place on an empty side.
  assign s11_rotation = (FAR_LEVELS && s11_op_row.total == '0) ? placed_window(
      pipe.s[11].offset, pipe.s[11].side
  ) [WIN_BUCKET_W-1:0] : s11_op_row.win_bucket[WIN_BUCKET_W-1:0];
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

  gob_topn_update #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_update (
      .row          (s11_op_row),
      .row_live     (op_live_s11),
      .row_tail     (op_tail_s11),
      .slot_base    (base_s11),
      .tail_pos     (op_tail_pos_s11),
      .op_pos       (op_pos_s11),
      .op_place_pos (op_place_pos_s11),
      .lane_rank    (lane_rank_s11),
      .own_lane     (own_lane_s11),
      .op           (op_s11),
      .side         (slot_side(pipe.s[11])),
      .offset       (pipe.s[11].offset),
      .old_count    (level.old_level.count),
      .new_level    (level.new_level),
      .pre_rank_bits(bm.s11_pre_rank_bits),
      .refill_bits  (bm.s11_refill_bits),
      .refill_valid (refill_s11 && (op_s11 || merge_s11)),
      .refill_rrow  (rrow_s11),
      .refill_lane  (lane_s11),
      .merge        (merge_s11),
      .zero         (zero_s11),
      .merge_level  (rc_merge_level),
      .merge_from   (rc_merge_from),
      .refused      (op_s11 && level.far_full),
      .in_far       (s11_in_far),
      .set_bit      (s11_set),
      .clear_bit    (s11_clear),
      .win_next     (s11_win_next),
      .row_next     (s11_next),
      .live_next    (s11_live),
      .tail_next    (s11_tail),
      .tail_pos_next(s11_tail_pos)
  );

  // Keep the refill rows of the last slots, and find the levels past the tail that they show.
  // This runs beside the S11 loop from registered inputs, and S12 appends the result.
  gob_topn_held #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .next_slot    (pipe.s[10]),
      .next_rrow    (rrow_s10),
      .next_rotation(s10_rotation),
      .refill_valid (refill_s11),
      .refill_rrow  (rrow_s11),
      .refill_lane  (lane_s11),
      .level_valid  (level.valid),
      .old_count    (level.old_level.count),
      .new_level    (level.new_level),
      .win_bucket   (s11_op_row.win_bucket),
      .total        (s11_op_row.total),
      .tail_valid   (op_live_s11[0]),
      .tail_pos     (op_tail_pos_s11),
      .pre_rank_bits(bm.s11_pre_rank_bits),
      .own_rank     (op_pos_s11.rank),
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

  // Hold both sides before the slot for S12
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s12    <= 1'b0;
      row_s12   <= 1'b0;
      we_s12    <= 1'b0;
      zero_s12  <= 1'b0;
      merge_s12 <= 1'b0;
      release_s12 <= 1'b0;
    end else begin
      op_s12    <= op_s11;
      row_s12   <= row_s11_op;
      we_s12    <= eng_s11 && pipe.s[11].eng.side_we;
      zero_s12  <= eng_s11 && pipe.s[11].eng.side_zero;
      merge_s12 <= merge_s11;
      release_s12 <= FAR_LEVELS && eng_s11 && pipe.s[11].eng.side_we && rc_merge_fill;
    end
  end

  always_ff @(posedge clk) begin
    release_level_s12 <= rc_merge_level;
  end

  always_ff @(posedge clk) begin
    book_s12            <= slot_book(pipe.s[11]);
    side_s12            <= slot_side(pipe.s[11]);
    pre_win_s12         <= s11_op_row.win_bucket;
    pre_far_s12         <= s11_op_row.far_levels;
    pre_best_valid_s12  <= s11_op_row.cache.used != '0;
    pre_best_s12        <= s11_op_row.cache.entry[0].offset;
    tail_pos_s12        <= s11_tail_pos;
    held_s12            <= rc_merge_held;
    merge_locate_s12    <= rc_merge_locate;
    merge_seq_s12       <= rc_merge_seq;
    merge_timestamp_s12 <= rc_merge_timestamp;
  end

  // Keep both sides as the slot found them. A side written by the slot right ahead is taken from
  // that slot's filled row at S12, because the loop started from the row before the fill.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_last_s12 <= '0;
    end else begin
      kept_last_s12 <= s11_last;
    end
  end

  always_ff @(posedge clk) begin
    kept_reg_s12 <= s11_row;
  end

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      kept_row_s12[side]   = kept_last_s12[side] ? written_row[1] : kept_reg_s12[side];
      kept_s12[side]       = shown_of(kept_row_s12[side].cache, USED_W'(TOPN_LEVELS));
      kept_total_s12[side] = kept_row_s12[side].total;
      kept_tail_s12[side]  = (1'(side) == SIDE_ASK) ? '0 : '1;
      for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
        if (USED_W'(k + 1) == kept_row_s12[side].cache.used) begin
          kept_tail_s12[side] = kept_row_s12[side].cache.entry[k].offset;
        end
      end
    end
  end

  assign pre_s12 = kept_s12[side_s12];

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

  // Apply an engine's window write or clear to the row. Levels that the new window leaves out
  // are far, so the far count follows from the new bitmap.
  assign window_levels_s12 = TOTAL_W'(unsigned'($countones(rc_wr_bitmap)));

  always_comb begin
    row_built_s12 = written_row[0];
    if (we_s12) begin
      row_built_s12.win_bucket = rc_wr_win_bucket;
      row_built_s12.far_levels = written_row[0].total - window_levels_s12;
      row_built_s12.far_above  = '0;
    end
    if (zero_s12) begin
      row_built_s12 = '0;
    end
  end

  // Take the release fill of a window write as the next levels past the tail, ranked in the new
  // window. Only the leading levels that follow the tail inside the new window are taken.
  always_comb begin
    logic run;
    run           = 1'b1;
    release_count = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      release_entry[k] = '0;
      release_rank[k]  = '0;
      if (k < PULL_LEVELS) begin
        release_entry[k].offset = release_level_s12[k].offset;
        release_entry[k].qty = release_level_s12[k].value.qty;
        release_entry[k].count = release_level_s12[k].value.count;
        release_rank[k] = rank_of_ring(release_level_s12[k].offset[RING_W-1:0],
                                       rc_wr_win_bucket[WIN_BUCKET_W-1:0], side_s12);
        run = run && release_level_s12[k].valid && release_level_s12[k].value.count != '0
            && in_window(release_level_s12[k].offset, rc_wr_win_bucket) &&
            (written_row[0].cache.used == '0 ||
             key_of(release_level_s12[k].offset, side_s12) > key_of(written_tail[0], side_s12));
        if (run) begin
          release_count = USED_W'(k + 1);
        end
      end
    end
  end

  assign release_tail_pos = pos_of(written_tail[0], rc_wr_win_bucket, side_s12);

  // Fill the cache behind its tail from the levels that the held rows show next, or from the
  // release fill of a window write
  assign fill_s12 = (op_s12 || merge_s12) && !we_s12 && !zero_s12;

  always_comb begin
    fill_entry    = held_next_entry;
    fill_rank     = held_next_rank;
    fill_count    = held_next_count;
    fill_tail_pos = tail_pos_s12;
    if (release_s12) begin
      fill_entry    = release_entry;
      fill_rank     = release_rank;
      fill_count    = release_count;
      fill_tail_pos = release_tail_pos;
    end
  end

  gob_topn_fill u_fill (
      .enable         (fill_s12 || release_s12),
      .row            (row_built_s12),
      .tail           (written_tail[0]),
      .tail_pos       (fill_tail_pos),
      .next_entry     (fill_entry),
      .next_rank      (fill_rank),
      .next_count     (fill_count),
      .row_filled     (row_filled_s12),
      .tail_filled    (tail_filled_s12),
      .tail_pos_filled(tail_pos_filled_s12)
  );

  // Keep a held view owed until its side is published. The S11 loop passes the bit through, so
  // a slot right behind the last writer of its side takes the bit that S12 gave that writer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_last_s12 <= 1'b0;
    end else begin
      own_last_s12 <= row_s11_op && s11_last[slot_side(pipe.s[11])];
    end
  end

  always_ff @(posedge clk) begin
    owed_last <= owed_next;
  end

  assign owed_s12 = !zero_s12 && (own_last_s12 ? owed_last : written_row[0].owed);

  always_comb begin
    owed_next = owed_s12;
    if (op_s12 || merge_s12) begin
      if (hold_mask[side_s12]) begin
        owed_next = 1'b1;
      end else if (publish_mask[side_s12]) begin
        owed_next = 1'b0;
      end
    end
  end

  always_comb begin
    row_out_s12      = row_filled_s12;
    row_out_s12.owed = owed_next;
  end

  assign bm.s12_we   = we_s12;
  assign bm.s12_zero = zero_s12;
  assign bm.s12_bits = rc_wr_bitmap;

  // Take the changed side from its written row and the other side as it was
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      post_s12[side] = ((op_s12 || merge_s12) && side_s12 == 1'(side)) ?
          shown_of(row_filled_s12.cache, USED_W'(TOPN_LEVELS)) : kept_s12[side];
    end
  end

  // S12: write the side back, or zero during the walk; a CLEAR zeroes both sides
  assign ram_waddr = init_done ? book_s12 : walk_book;
  assign ram_wdata = init_done ? row_out_s12 : '0;
  for (genvar side = 0; side < SIDES; side++) begin : g_write
    assign ram_we[side] = !init_done || (row_s12 && (side_s12 == 1'(unsigned'(side)) || zero_s12));
  end

  // Detect a change of the published levels
  assign changed = (op_s12 || merge_s12) && pre_s12 != post_s12[side_s12];
  always_comb begin
    change_mask = '0;
    change_mask[side_s12] = changed;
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

  // Gather what the slot publishes, before the views that wait for a far pull are held
  always_comb begin
    publish_pre = '0;
    if (slot_s12 && !replace_first) begin
      publish_pre = change_mask | (replace_second ? replace_mask : 2'b00);
    end
    if (merge_s12 && (held_s12 || owed_s12)) begin
      publish_pre[side_s12] = 1'b1;
    end
    if (bookst.quiet_s12) begin
      publish_pre = '0;
    end
  end

  // Recenter triggers, far pulls and held views
  for (genvar side = 0; side < SIDES; side++) begin : g_kept_used
    assign kept_used_s12[side] = kept_s12[side].used;
  end

  gob_topn_far #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) u_far (
      .op              (op_s12),
      .window_write    (we_s12),
      .release_fill    (release_s12),
      .merge           (merge_s12),
      .side            (side_s12),
      .pre_win         (pre_win_s12),
      .pre_far         (pre_far_s12),
      .pre_best_valid  (pre_best_valid_s12),
      .pre_best        (pre_best_s12),
      .pre_buckets     (bm.s12_pre_buckets),
      .win_bucket      (row_built_s12.win_bucket),
      .total           (row_built_s12.total),
      .far_levels      (row_built_s12.far_levels),
      .far_above       (row_built_s12.far_above),
      .owed            (owed_s12),
      .cache           (row_filled_s12.cache),
      .post_buckets    (bm.s12_post_buckets),
      .rank_bits       (bm.s12_rank_bits),
      .tail_pos        (tail_pos_filled_s12),
      .shown_used      (post_s12[side_s12].used),
      .kept_used       (kept_used_s12),
      .kept_total      (kept_total_s12),
      .kept_tail       (kept_tail_s12),
      .publish         (publish_pre),
      .trig            (rc.trig),
      .trig_jump       (rc.trig_jump),
      .pull_req        (rc.pull_req),
      .pull_side       (rc.pull_side),
      .pull_from       (rc.pull_from),
      .pull_wait       (rc.pull_wait),
      .pull_second_req (rc.pull_second_req),
      .pull_second_from(rc.pull_second_from),
      .pull_late       (stat.pull_late),
      .hold            (hold_mask)
  );

  assign rc.trig_book = book_s12;
  assign rc.trig_side = side_s12;
  assign rc.pull_book = book_s12;
  assign publish_mask = publish_pre & ~hold_mask;
  assign rc.pull_published = publish_mask;

  // Fill both views
  for (genvar side = 0; side < SIDES; side++) begin : g_view
    gob_topn_view u_view (
        .cache(post_s12[side]),
        .side (1'(side)),
        .base (merge_s12 ? row_built_s12.base : base_s12),
        .view (view.view[side])
    );
  end

  assign view.valid     = publish_mask != '0;
  assign view.side_mask = publish_mask;
  assign view.book      = book_s12;
  assign view.locate    = merge_s12 ? merge_locate_s12 : pipe.s[12].evt.locate;
  assign view.state     = bookst.state_s12;
  assign view.seq       = merge_s12 ? merge_seq_s12 : pipe.s[12].evt.seq;
  assign view.timestamp = merge_s12 ? merge_timestamp_s12 : pipe.s[12].evt.timestamp;

  // Present both sides of an engine's book at S6
  assign rc.st_valid    = pipe.s[6].valid && pipe.s[6].kind == SLOT_ENGINE && pipe.s[6].eng.side_re;

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      rc.st_win_bucket[side] = ram_row[side].win_bucket;
      rc.st_bitmap[side] = '0;
      rc.st_bitmap[side][WIN_TICKS-1:0] = bm.s6_bits[side];
      for (int unsigned word = 0; word < BM_WORDS; word++) begin
        rc.st_bitmap[side][WIN_TICKS+word] = |bm.s6_bits[side][word*BM_WORD_W+:BM_WORD_W];
      end
      rc.st_best_valid[side] = ram_row[side].cache.used != '0;
      rc.st_tail_valid[side] = ram_row[side].cache.used != '0;
      rc.st_best[side] = ram_row[side].cache.entry[0].offset;
      rc.st_tail[side] = '0;
      for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
        if (USED_W'(k + 1) == ram_row[side].cache.used) begin
          rc.st_tail[side] = ram_row[side].cache.entry[k].offset;
        end
      end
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
