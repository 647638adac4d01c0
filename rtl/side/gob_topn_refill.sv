// Refill row pick, request and patch

module gob_topn_refill
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           gob_pipe_if.unit                           pipe,
           gob_level_if.reader                        level,
           gob_refill_if.topn                         refill,
    input  gob_topn_row_t                             ram_row           [          2],
    input  logic               [          S6_FWD-1:0] s6_sel            [          2],
    input  gob_topn_row_t                             fwd_row           [  FWD_DEPTH],
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_topn_row_t                             row_built_s12,
    input  gob_topn_row_t                             ahead_row,
    input  gob_topn_row_t                             loop_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      row_s11_op,
    input  logic                                      zero_s11,
    input  logic                                      op_s11,
    input  logic                                      s11_in_far,
    output logic               [          S6_FWD-1:0] s6_fwd_sel,
    output logic               [    WIN_BUCKET_W-1:0] s6_search_rotation,
    output logic                                      s7_from_valid,
    output logic               [          RING_W-1:0] s7_from_rank,
    output logic               [       WIN_TICKS-1:0] s7_add_bits,
    output logic               [       WIN_TICKS-1:0] s7_drop_bits,
    output logic               [LVL_ROWS_PER_WIN-1:0] s7_picked_rows,
    input  logic                                      s7_found,
    input  logic               [      LVL_RROW_W-1:0] s7_rrow,
    input  logic                                      s7_own_set        [          2],
    output logic                                      rd_level,
    output logic                                      rd_far,
    output logic               [      LVL_RROW_W-1:0] rrow_s10,
    output logic                                      refill_s11,
    output logic               [      LVL_RROW_W-1:0] rrow_s11,
    output gob_level_t                                lane_s11          [LVL_PER_ROW]
);

  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned PATCHES = 3;
  localparam int unsigned PLACING = 4;

  // Level written by a slot in S11 and still missing from a refill row
  typedef struct packed {
    logic                valid;
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          value;
  } level_note_t;

  // Refill request of an older slot, by stage from S8 to S12
  typedef struct packed {
    logic                  valid;
    logic [BOOK_W-1:0]     book;
    logic                  side;
    logic [LVL_RROW_W-1:0] rrow;
  } pick_tag_t;

  gob_cache_t                     s6_cache;
  gob_cache_t                     s7_cache;
  logic        [    BUCKET_W-1:0] s6_win;
  logic        [     TOTAL_W-1:0] s6_total;
  logic        [WIN_BUCKET_W-1:0] s6_rotation;
  logic                           s6_last_older;
  logic                           s6_s10_older;
  logic        [       OLDER-1:0] s6_same_side;
  logic        [WIN_BUCKET_W-1:0] s7_rotation;
  logic        [    BUCKET_W-1:0] s7_win;
  logic        [     TOTAL_W-1:0] s7_total;
  logic        [    BUCKET_W-1:0] s7_known_win;
  logic        [     TOTAL_W-1:0] s7_known_total;
  logic                           s7_may_place;
  logic                           s7_last_older;
  logic                           s7_base_last;
  logic                           s7_s11_older;
  logic        [       OLDER-1:0] s7_same_side;
  logic                           op_s7;
  logic        [     PLACING-1:0] s7_placing;
  logic        [       OLDER-1:0] s7_new_level;
  logic        [       OLDER-1:0] s7_add_valid;
  logic        [       OLDER-1:0] s7_removal_valid;
  logic        [    OFFSET_W-1:0] s7_older_offset  [  OLDER];
  logic        [       OLDER-1:0] s7_pick_valid;
  logic        [  LVL_RROW_W-1:0] s7_pick_rrow     [  OLDER];
  gob_cache_t                     s7_base_cache;
  logic        [    BUCKET_W-1:0] s7_base_win;
  logic                           s7_want;
  logic        [  LVL_RROW_W-1:0] s7_want_rrow;
  logic                           s7_own_row;
  pick_tag_t                      pick             [  OLDER];
  logic                           refill_req_s8;
  logic                           refill_pred_s8;
  logic                           merge_s7;
  logic                           refill_merge_s8;
  logic        [  LVL_RROW_W-1:0] pred_rrow_s8;
  logic        [  LVL_RROW_W-1:0] own_rrow_s8;
  logic                           refill_side_s8;
  logic        [      BOOK_W-1:0] refill_book_s8;
  logic        [  LVL_RROW_W-1:0] refill_rrow_s8;
  logic                           refill_s9;
  logic                           refill_s10;
  logic        [  LVL_RROW_W-1:0] rrow_s9;
  logic        [      BOOK_W-1:0] book_s10;
  logic                           side_s10;
  gob_level_t                     lane_s10         [  LANES];
  level_note_t                    note             [PATCHES];
  level_note_t                    note_s12;
  level_note_t                    note_s13;

  // S6: take the newest filled row of the slot's side. The row that S12 fills in this cycle is
  // taken at S7 from the record of written rows instead.
  always_comb begin
    s6_cache = ram_row[slot_side(pipe.s[6])].cache;
    s6_win   = ram_row[slot_side(pipe.s[6])].win_bucket;
    s6_total = ram_row[slot_side(pipe.s[6])].total;
    for (int age = S6_FWD - 1; age >= 2; age--) begin
      if (s6_sel[slot_side(pipe.s[6])][age]) begin
        s6_cache = fwd_row[age-1].cache;
        s6_win   = fwd_row[age-1].win_bucket;
        s6_total = fwd_row[age-1].total;
      end
    end
    if (s6_sel[slot_side(pipe.s[6])][1]) begin
      s6_win   = row_built_s12.win_bucket;
      s6_total = row_built_s12.total;
    end
  end

  assign s6_rotation = s6_win[WIN_BUCKET_W-1:0];
  assign s6_fwd_sel = s6_sel[slot_side(pipe.s[6])];
  assign s6_search_rotation = s6_rotation;

  // Mark the slot that writes the row of the next cycle, the older slot of the side whose level
  // operation is exact by S7, and the slots of the side between S7 and S11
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

  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      s6_same_side[k] = pipe.s[7+k].valid && pipe.s[7+k].kind != SLOT_ENGINE
                     && pipe.s[7+k].book == pipe.s[6].book && pipe.s[7+k].side == pipe.s[6].side;
    end
  end

  always_ff @(posedge clk) begin
    s7_cache    <= s6_cache;
    s7_rotation <= s6_rotation;
    s7_win      <= s6_win;
    s7_total    <= s6_total;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_last_older <= 1'b0;
      s7_base_last  <= 1'b0;
      s7_s11_older  <= 1'b0;
      s7_same_side  <= '0;
    end else begin
      s7_last_older <= s6_last_older;
      s7_base_last  <= s6_sel[slot_side(pipe.s[6])][1];
      s7_s11_older  <= s6_s10_older;
      s7_same_side  <= s6_same_side;
    end
  end

  // S7: mark the ADDs of the side in flight that may make a new level
  assign op_s7 = pipe.s[7].valid && pipe.s[7].tracked && pipe.s[7].lvl_valid
              && pipe.s[7].kind != SLOT_ENGINE;

  gob_topn_classify u_classify (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe        (pipe),
      .own_set     (s7_own_set),
      .from_written(s7_last_older),
      .win_bucket  (s7_known_win),
      .s11_left    (level.new_level.count != '0),
      .new_level   (s7_new_level)
  );

  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      s7_add_valid[k] = s7_new_level[k] && s7_same_side[k];
      s7_removal_valid[k] = s7_same_side[k] && pipe.s[8+k].tracked && pipe.s[8+k].lvl_valid
                         && pipe.s[8+k].lvl_cnt && !pipe.s[8+k].lvl_add;
      s7_older_offset[k] = pipe.s[8+k].offset;
    end
  end

  // Take the rows picked by the older slots of the side in flight
  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      s7_pick_valid[k] = pick[k].valid && pick[k].book == slot_book(pipe.s[7]) &&
          pick[k].side == slot_side(pipe.s[7]);
      s7_pick_rrow[k] = pick[k].rrow;
    end
  end

  // Search past the tail of the newest filled row, which is the row written in the last cycle
  // when its writer was in S12 at S6
  assign s7_base_cache = s7_base_last ? ahead_row.cache : s7_cache;
  assign s7_base_win   = s7_base_last ? ahead_row.win_bucket : s7_win;

  gob_topn_pick u_pick (
      .side         (slot_side(pipe.s[7])),
      .rotation     (s7_rotation),
      .win_bucket   (s7_base_win),
      .cache        (s7_base_cache),
      .add_valid    (s7_add_valid),
      .removal_valid(s7_removal_valid),
      .older_offset (s7_older_offset),
      .pick_valid   (s7_pick_valid),
      .pick_rrow    (s7_pick_rrow),
      .from_valid   (s7_from_valid),
      .from_rank    (s7_from_rank),
      .add_bits     (s7_add_bits),
      .drop_bits    (s7_drop_bits),
      .picked_rows  (s7_picked_rows)
  );

  assign s7_want      = s7_found;
  assign s7_want_rrow = s7_rrow;

  // Read the slot's own row when nothing else follows the tail, so that a new window level
  // behind the far levels of a partial cache is appended there. The choice is made at S8 to
  // keep it off the pick's path.
  assign s7_own_row   = FAR_LEVELS && pipe.s[7].lvl_add && pipe.s[7].lvl_cnt && !rd_far;

  // Read the first row left for a pull merge too, which appends it when window levels follow
  // the tail
  assign merge_s7     = FAR_LEVELS && row_engine(pipe.s[7]) && pipe.s[7].eng.pull_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_req_s8   <= 1'b0;
      refill_pred_s8  <= 1'b0;
      refill_merge_s8 <= 1'b0;
    end else begin
      refill_req_s8   <= (op_s7 && (s7_want || s7_own_row)) || (merge_s7 && s7_want);
      refill_pred_s8  <= op_s7 && s7_want;
      refill_merge_s8 <= merge_s7;
    end
  end

  // Choose the stores that the S7 level is read from. While the side is empty, or may be
  // emptied and placed again by the older slots in flight, the window is not known yet.
  always_comb begin
    s7_placing[0] = s7_s11_older && level.valid;
    for (int unsigned k = 1; k < PLACING; k++) begin
      s7_placing[k] = pipe.side_older[PLACING-1-k] && pipe.s[11-k].kind != SLOT_ENGINE;
    end
  end

  assign s7_known_win = s7_last_older ? loop_row.win_bucket : s7_win;
  assign s7_known_total = s7_last_older ? loop_row.total : s7_total;
  assign s7_may_place   = s7_known_total == '0 || (s7_known_total <= TOTAL_W'(PLACING) && |s7_placing);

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
    pred_rrow_s8   <= s7_want_rrow;
    own_rrow_s8    <= pipe.s[7].offset[RING_W-1:LVL_SLOT_W];
  end

  assign refill_rrow_s8 = (refill_pred_s8 || refill_merge_s8) ? pred_rrow_s8 : own_rrow_s8;

  assign refill.req = refill_req_s8;
  assign refill.side = refill_side_s8;
  assign refill.book = refill_book_s8;
  assign refill.rrow = refill_rrow_s8;

  // Keep every request to S12 for the picks of younger slots
  assign pick[0] = '{
          valid: refill_req_s8,
          book: refill_book_s8,
          side: refill_side_s8,
          rrow: refill_rrow_s8
      };

  for (genvar k = 1; k < OLDER; k++) begin : g_pick
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pick[k].valid <= 1'b0;
      end else begin
        pick[k].valid <= pick[k-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      pick[k].book <= pick[k-1].book;
      pick[k].side <= pick[k-1].side;
      pick[k].rrow <= pick[k-1].rrow;
    end
  end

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
