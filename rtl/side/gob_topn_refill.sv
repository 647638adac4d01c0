// Refill row prediction, request and patch

module gob_topn_refill
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           gob_pipe_if.unit                       pipe,
           gob_level_if.reader                    level,
           gob_refill_if.topn                     refill,
    input  gob_topn_row_t                         ram_row           [          2],
    input  logic               [      S6_FWD-1:0] s6_sel            [          2],
    input  gob_topn_row_t                         fwd_row           [  FWD_DEPTH],
    input  logic               [    OFFSET_W-1:0] fwd_tail          [  FWD_DEPTH],
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_topn_row_t                         row_built_s12,
    input  gob_topn_row_t                         loop_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [    OFFSET_W-1:0] loop_tail,
    input  logic                                  row_s11_op,
    input  logic                                  zero_s11,
    input  logic                                  op_s11,
    input  logic                                  s11_in_far,
    input  logic               [      USED_W-1:0] s11_used_next,
    input  gob_tail_pos_t                         s11_tail_pos,
    output logic               [      S6_FWD-1:0] s6_fwd_sel,
    output logic               [WIN_BUCKET_W-1:0] s6_search_rotation,
    output logic                                  s6_from_valid,
    output logic               [      RING_W-1:0] s6_from_rank,
    output logic                                  s7_from_valid,
    output logic               [      RING_W-1:0] s7_from_rank,
    input  logic               [     S7_NEXT-1:0] s7_found          [          2],
    input  logic               [  LVL_RROW_W-1:0] s7_rrow           [          2][         S7_NEXT],
    input  logic               [NEXT_COUNT_W-1:0] s7_running        [          2][LVL_ROWS_PER_WIN],
    input  logic                                  s7_own_set        [          2],
    output logic                                  rd_level,
    output logic                                  rd_far,
    output logic               [  LVL_RROW_W-1:0] rrow_s10,
    output logic                                  refill_s11,
    output logic               [  LVL_RROW_W-1:0] rrow_s11,
    output gob_level_t                            lane_s11          [LVL_PER_ROW]
);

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

  logic          [      USED_W-1:0] s6_used;
  logic          [    OFFSET_W-1:0] s6_tail;
  gob_cache_t                       s6_cache;
  gob_cache_t                       s7_cache;
  logic          [    BUCKET_W-1:0] s6_win;
  logic          [     TOTAL_W-1:0] s6_total;
  logic          [     TOTAL_W-1:0] s6_above;
  logic          [      USED_W-1:0] s6_cached;
  logic                             s7_full;
  logic          [     ABOVE_W-1:0] s7_above;
  logic                             written_full;
  logic          [     ABOVE_W-1:0] written_above;
  gob_tail_pos_t                    s6_tail_pos;
  logic          [WIN_BUCKET_W-1:0] s6_rotation;
  logic                             s6_last_older;
  logic                             s6_s10_older;
  logic          [      USED_W-1:0] s7_used;
  logic          [WIN_BUCKET_W-1:0] s7_rotation;
  logic          [      RING_W-1:0] s7_tail;
  logic          [    BUCKET_W-1:0] s7_win;
  logic          [     TOTAL_W-1:0] s7_total;
  logic          [    BUCKET_W-1:0] s7_known_win;
  logic          [       OLDER-1:0] s7_far_ahead       [      2];
  logic          [       OLDER-1:0] s7_far_behind      [      2];
  logic                             s7_tail_above;
  logic                             s7_tail_below;
  logic                             written_tail_above;
  logic                             written_tail_below;
  logic          [     TOTAL_W-1:0] s7_known_total;
  logic                             s7_may_place;
  logic                             s7_last_older;
  logic                             s7_s11_older;
  logic                             op_s7;
  logic          [       OLDER-1:0] s7_older;
  logic          [       OLDER-1:0] s7_removal;
  logic          [       OLDER-1:0] s7_adding;
  logic          [       OLDER-1:0] s7_new_level;
  logic                             s7_own_cached;
  logic          [      USED_W-1:0] s7_cached;
  logic                             s7_uncached_above  [      2];
  logic                             s7_own_far_ahead   [      2];
  logic                             s7_own_behind      [      2];
  logic                             s7_own_open;
  logic                             s7_open_s7;
  logic          [       OLDER-1:0] s7_open_level;
  logic          [    OFFSET_W-1:0] s7_own_offset      [  OLDER];
  logic          [       OLDER-1:0] s7_older_refill;
  logic          [  LVL_RROW_W-1:0] s7_older_rrow      [  OLDER];
  logic                             s7_want;
  logic                             s7_own_row;
  logic          [  LVL_RROW_W-1:0] s7_want_rrow;
  logic          [      RING_W-1:0] written_tail_rank;
  logic          [             1:0] s7_want_source;
  logic          [  LVL_RROW_W-1:0] s7_want_rrow_source[      2];
  logic                             refill_req_s8;
  logic                             refill_pred_s8;
  logic                             merge_s7;
  logic                             refill_merge_s8;
  logic                             written_tail_open;
  logic          [  LVL_RROW_W-1:0] pred_rrow_s8;
  logic          [  LVL_RROW_W-1:0] own_rrow_s8;
  logic                             refill_side_s8;
  logic          [      BOOK_W-1:0] refill_book_s8;
  logic          [  LVL_RROW_W-1:0] refill_rrow_s8;
  logic                             refill_s9;
  logic                             refill_s10;
  logic          [  LVL_RROW_W-1:0] rrow_s9;
  logic          [      BOOK_W-1:0] book_s10;
  logic                             side_s10;
  gob_level_t                       lane_s10           [  LANES];
  level_note_t                      note               [PATCHES];
  level_note_t                      note_s12;
  level_note_t                      note_s13;

  // S6: take the newest written row of the slot's side. The row in S12 is taken before its fill,
  // which would otherwise lead the S6 search, so the search may start from a shorter cache.
  // The S11 loop of the slot still starts from the filled row.

  always_comb begin
    s6_used = ram_row[slot_side(pipe.s[6])].cache.used;
    s6_cache = ram_row[slot_side(pipe.s[6])].cache;
    s6_win = ram_row[slot_side(pipe.s[6])].win_bucket;
    s6_total = ram_row[slot_side(pipe.s[6])].total;
    s6_above = ram_row[slot_side(pipe.s[6])].far_above;
    s6_cached = ram_row[slot_side(pipe.s[6])].cached_above;
    s6_tail = tail_of(ram_row[slot_side(pipe.s[6])].cache, '0);
    for (int age = S6_FWD - 1; age >= 2; age--) begin
      if (s6_sel[slot_side(pipe.s[6])][age]) begin
        s6_used = fwd_row[age-1].cache.used;
        s6_cache = fwd_row[age-1].cache;
        s6_win = fwd_row[age-1].win_bucket;
        s6_total = fwd_row[age-1].total;
        s6_above = fwd_row[age-1].far_above;
        s6_cached = fwd_row[age-1].cached_above;
        s6_tail = fwd_tail[age-1];
      end
    end
    if (s6_sel[slot_side(pipe.s[6])][1]) begin
      s6_used = row_built_s12.cache.used;
      s6_cache = row_built_s12.cache;
      s6_win = row_built_s12.win_bucket;
      s6_total = row_built_s12.total;
      s6_above = row_built_s12.far_above;
      s6_cached = row_built_s12.cached_above;
      s6_tail = loop_tail;
    end
  end

  // Search from the tail, from the window's start past a tail above it, and nowhere past a
  // tail below it
  assign s6_rotation = s6_win[WIN_BUCKET_W-1:0];
  assign s6_tail_pos = pos_of(s6_tail, s6_win, slot_side(pipe.s[6]));
  assign s6_fwd_sel = s6_sel[slot_side(pipe.s[6])];
  assign s6_search_rotation = s6_rotation;
  assign s6_from_valid = s6_used != '0 && !s6_tail_pos.above;
  assign s6_from_rank = s6_tail_pos.below ? '1 : s6_tail_pos.rank;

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
    s7_used       <= s6_used;
    s7_cache      <= s6_cache;
    s7_rotation   <= s6_rotation;
    s7_tail       <= s6_tail[RING_W-1:0];
    s7_tail_above <= s6_tail_pos.above;
    s7_tail_below <= s6_tail_pos.below;
    s7_win        <= s6_win;
    s7_total      <= s6_total;
    s7_cached     <= s6_cached;
  end

  // Note a full cache, whose reserved places count with its entries, and the far levels above
  // the window that an older slot's far level above it meets, kept up to the limit that matters
  always_ff @(posedge clk) begin
    s7_full  <= full_of(FAR_LEVELS, s6_used, s6_above, s6_cached);
    s7_above <= above_kept(s6_above);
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
      s7_adding[k]  = s7_new_level[k];
    end
    for (int unsigned k = 0; k < OLDER; k++) begin
      s7_own_offset[k] = pipe.s[11-k].offset;
    end
  end

  // Find the slot's tick among the levels cached in the row searched. A far tick has no bit, so
  // this is what shows an existing far level above the window.
  always_comb begin
    gob_cache_t searched;
    searched = s7_last_older ? loop_row.cache : s7_cache;
    s7_own_cached = 1'b0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < searched.used && searched.entry[k].offset == pipe.s[7].offset) begin
        s7_own_cached = 1'b1;
      end
    end
  end

  // Leave the outcome of an ADD open at an uncached far tick above the window while the row
  // searched keeps uncached far levels above the window, one of which it may add to
  assign s7_uncached_above[0] = s7_above > ABOVE_W'(s7_cached);
  assign s7_uncached_above[1] = loop_row.far_above > TOTAL_W'(loop_row.cached_above);

  always_comb begin
    for (int unsigned source = 0; source < 2; source++) begin
      logic [BUCKET_W-1:0] source_win;
      source_win = (source == 0) ? s7_win : loop_row.win_bucket;
      s7_own_far_ahead[source] = FAR_LEVELS && !in_window(pipe.s[7].offset, source_win) &&
          better_than_window(pipe.s[7].offset, source_win, pipe.s[7].side);
    end
  end

  // Take a far tick above the window ahead of the last cached one for a new level, because the
  // uncached far levels above the window all lie behind the cached ones
  always_comb begin
    for (int unsigned source = 0; source < 2; source++) begin
      gob_cache_entry_t [TOPN_CACHE-1:0] entries;
      logic             [    USED_W-1:0] cached;
      logic             [  OFFSET_W-1:0] last_key;
      entries  = (source == 0) ? s7_cache.entry : loop_row.cache.entry;
      cached   = (source == 0) ? s7_cached : loop_row.cached_above;
      last_key = '0;
      for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
        if (USED_W'(k + 1) == cached) begin
          last_key = key_of(entries[k].offset, pipe.s[7].side);
        end
      end
      s7_own_behind[source] = cached == '0 || key_of(pipe.s[7].offset, pipe.s[7].side) > last_key;
    end
  end

  assign s7_own_open = s7_last_older ?
      s7_own_far_ahead[1] && s7_uncached_above[1] && s7_own_behind[1] && !s7_own_cached :
      s7_own_far_ahead[0] && s7_uncached_above[0] && s7_own_behind[0] && !s7_own_cached;

  // Count an added order as a new level when its tick was neither set nor cached and its outcome
  // is not open
  gob_topn_classify u_classify (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .own_set     (s7_own_set),
      .own_cached  (s7_own_cached),
      .own_open    (s7_own_open),
      .from_written(s7_last_older),
      .win_bucket  (s7_known_win),
      .s11_left    (level.new_level.count != '0),
      .new_level   (s7_new_level),
      .open_level  (s7_open_level),
      .open_s7     (s7_open_s7)
  );

  assign s7_older_refill  = {refill_pred_s8, refill_s9, refill_s10, refill_s11};
  assign s7_older_rrow[0] = rrow_s11;
  assign s7_older_rrow[1] = rrow_s10;
  assign s7_older_rrow[2] = rrow_s9;
  assign s7_older_rrow[3] = pred_rrow_s8;

  // Search the row written in the last cycle from its own tail, and from the window's start past
  // an empty cache or a tail above the window
  always_ff @(posedge clk) begin
    written_tail_rank  <= s11_tail_pos.below ? '1 : s11_tail_pos.rank;
    written_tail_above <= s11_tail_pos.above;
    written_tail_below <= s11_tail_pos.below;
    written_tail_open  <= s11_tail_pos.above || s11_used_next == '0;
  end

  assign s7_from_rank = written_tail_rank;
  assign s7_from_valid = !written_tail_open;

  // Note the same of the row written in the last cycle
  assign written_full = full_of(
      FAR_LEVELS, loop_row.cache.used, loop_row.far_above, loop_row.cached_above
  );
  assign written_above = above_kept(loop_row.far_above);

  // Place the older levels outside the window of each source ahead of it or behind it
  always_comb begin
    for (int unsigned source = 0; source < 2; source++) begin
      for (int unsigned k = 0; k < OLDER; k++) begin
        logic [BUCKET_W-1:0] source_win;
        source_win = (source == 0) ? s7_win : loop_row.win_bucket;
        s7_far_ahead[source][k] = FAR_LEVELS && !in_window(s7_own_offset[k], source_win) &&
            better_than_window(s7_own_offset[k], source_win, pipe.s[7].side);
        s7_far_behind[source][k] = FAR_LEVELS && !in_window(s7_own_offset[k], source_win) &&
            !better_than_window(s7_own_offset[k], source_win, pipe.s[7].side);
      end
    end
  end

  // Predict for the older row and for the row written in the last cycle, and pick late
  for (genvar source = 0; source < 2; source++) begin : g_predict
    gob_topn_predict u_predict (
        .side        (pipe.s[7].side),
        .older       (s7_older),
        .removal     (s7_removal),
        .adding      (s7_adding),
        .open        (s7_open_level),
        .own_open    (s7_open_s7),
        .own_offset  (s7_own_offset),
        .far_ahead   (s7_far_ahead[source]),
        .far_behind  (s7_far_behind[source]),
        .older_refill(s7_older_refill),
        .older_rrow  (s7_older_rrow),
        .used        ((source == 0) ? s7_used : loop_row.cache.used),
        .full        ((source == 0) ? s7_full : written_full),
        .far_above   ((source == 0) ? s7_above : written_above),
        .cache       ((source == 0) ? s7_cache : loop_row.cache),
        .rotation    (s7_rotation),
        .tail_offset ((source == 0) ? s7_tail : loop_tail[RING_W-1:0]),
        .tail_above  ((source == 0) ? s7_tail_above : written_tail_above),
        .tail_below  ((source == 0) ? s7_tail_below : written_tail_below),
        .found       (s7_found[source]),
        .rrow        (s7_rrow[source]),
        .running     (s7_running[source]),
        .want        (s7_want_source[source]),
        .want_rrow   (s7_want_rrow_source[source])
    );
  end

  assign s7_want = s7_last_older ? s7_want_source[1] : s7_want_source[0];
  assign s7_want_rrow = s7_last_older ? s7_want_rrow_source[1] : s7_want_rrow_source[0];

  // Read the slot's own row when nothing else follows the tail, so that a new window level
  // behind the far levels of a partial cache is appended there. The choice is made at S8 to
  // keep it off the prediction's path, and the prediction of later slots sees only predicted
  // rows. A level that an older slot may place the window around is read from both stores, and
  // it reads its row too, because it can become the first level of an emptied cache.
  assign s7_own_row = FAR_LEVELS && pipe.s[7].lvl_add && pipe.s[7].lvl_cnt && rd_level;

  // Read the row of the first level past the tail for a pull merge, which appends it when
  // window levels follow the tail
  assign merge_s7 = FAR_LEVELS && row_engine(pipe.s[7]) && pipe.s[7].eng.pull_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_req_s8   <= 1'b0;
      refill_pred_s8  <= 1'b0;
      refill_merge_s8 <= 1'b0;
    end else begin
      refill_req_s8   <= (op_s7 && (s7_want || s7_own_row))
                      || (merge_s7 && s7_found[s7_last_older][0]);
      refill_pred_s8 <= op_s7 && s7_want;
      refill_merge_s8 <= merge_s7;
    end
  end

  // Choose the stores that the S7 level is read from. While the side is empty, or may be
  // emptied and placed again by the older slots in flight, the window is not known yet.
  assign s7_known_win   = s7_last_older ? loop_row.win_bucket : s7_win;
  assign s7_known_total = s7_last_older ? loop_row.total : s7_total;
  assign s7_may_place   = s7_known_total == '0 || (s7_known_total <= TOTAL_W'(OLDER) && |s7_older);

  always_comb begin
    rd_level = 1'b1;
    rd_far   = 1'b0;
    if (FAR_LEVELS) begin
      rd_level = s7_may_place || in_window(pipe.s[7].offset, s7_known_win);
      rd_far   = s7_may_place || !in_window(pipe.s[7].offset, s7_known_win);
    end
  end

  always_ff @(posedge clk) begin
    refill_side_s8 <= slot_side(pipe.s[7]);
    refill_book_s8 <= slot_book(pipe.s[7]);
    pred_rrow_s8   <= merge_s7 ? s7_rrow[s7_last_older][0] : s7_want_rrow;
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


endmodule
