// Cache loop of the S11 slot and what it takes from S10

module gob_topn_loop
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  logic                                  clk,
           gob_pipe_if.unit                       pipe,
           gob_level_if.reader                    level,
    input  gob_topn_row_t                         rows_s10       [          2],
    input  logic               [   FWD_DEPTH-1:0] s11_sel_next   [          2],
    input  gob_topn_row_t                         fwd_row        [  FWD_DEPTH],
    input  logic               [    OFFSET_W-1:0] fwd_tail       [  FWD_DEPTH],
    input  logic               [  LVL_RROW_W-1:0] rrow_s10,
    input  logic               [     PRICE_W-1:0] base_s11,
    input  logic                                  op_s11,
    input  logic                                  merge_s11,
    input  logic                                  zero_s11,
    input  logic                                  refill_s11,
    input  logic               [  LVL_RROW_W-1:0] rrow_s11,
    input  gob_level_t                            lane_s11       [LVL_PER_ROW],
    input  logic               [   WIN_TICKS-1:0] pre_rank_bits,
    input  logic               [ LVL_PER_ROW-1:0] refill_bits,
    input  gob_pulled_t        [ PULL_LEVELS-1:0] rc_merge_level,
    input  logic               [    OFFSET_W-1:0] rc_merge_from,
    output logic                                  pick_far,
    output logic               [WIN_BUCKET_W-1:0] s10_rotation,
    output logic                                  s10_far,
    output logic               [WIN_BUCKET_W-1:0] s11_rotation,
    output gob_topn_row_t                         op_row_s11,
    output logic               [  TOPN_CACHE-1:0] op_live_s11,
    output logic               [    OFFSET_W-1:0] op_tail_s11,
    output gob_tail_pos_t                         op_tail_pos_s11,
    output logic               [      RING_W-1:0] op_rank_s11,
    output logic                                  s11_in_far,
    output logic                                  s11_set,
    output logic                                  s11_clear,
    output gob_topn_row_t                         s11_next,
    output logic               [    OFFSET_W-1:0] s11_tail,
    output gob_tail_pos_t                         s11_tail_pos
);

  localparam int unsigned LANES = LVL_PER_ROW;

  logic          [  BUCKET_W-1:0] s11_win_next;
  logic          [TOPN_CACHE-1:0] s11_live;
  gob_tail_pos_t                  op_pos_s11;

  assign op_rank_s11 = op_pos_s11.rank;

  logic          [OFFSET_W-1:0] s10_tail;
  logic          [BUCKET_W-1:0] s10_win;
  logic          [BUCKET_W-1:0] s10_pick_win;
  gob_tail_pos_t                op_place_pos_s11;
  logic          [  RING_W-1:0] lane_rank_s11    [LANES];
  logic          [   LANES-1:0] own_lane_s11;
  logic          [OFFSET_W-1:0] offset_s11;
  logic                         side_s11;
  logic                         far_s11;
  logic          [BUCKET_W-1:0] placed_s11;

  // Load the slot's own side with the loop result when the slot just ahead wrote it, so that
  // the loop starts from a register and not from a wide late select
  always_comb begin
    s10_tail = tail_of(rows_s10[slot_side(pipe.s[10])].cache, '0);
    s10_win  = rows_s10[slot_side(pipe.s[10])].win_bucket;
    for (int age = FWD_DEPTH - 1; age >= 1; age--) begin
      if (s11_sel_next[slot_side(pipe.s[10])][age]) begin
        s10_tail = fwd_tail[age-1];
        s10_win  = fwd_row[age-1].win_bucket;
      end
    end
    s10_pick_win = s10_win;
    if (s11_sel_next[slot_side(pipe.s[10])][0]) begin
      s10_win      = s11_win_next;
      s10_pick_win = op_row_s11.win_bucket;
    end
  end

  // Pick the store of a level read from both. The slot in S11 moves the window only when it
  // places it on an empty side, and then both stores hold zero for this level, so the window
  // from before it will do and the S11 loop stays off this path.
  assign pick_far = FAR_LEVELS && !in_window(pipe.s[10].offset, s10_pick_win);

  // Rank the slot's level and the refill lanes one stage early, in the window the slot will
  // see and in the window its level would place
  assign s10_rotation = s10_win[WIN_BUCKET_W-1:0];

  // Register the slot's own level a stage early, so that the loop does not start at the port
  assign s10_far = !in_window(pipe.s[10].offset, s10_win);

  always_ff @(posedge clk) begin
    offset_s11 <= pipe.s[10].offset;
    side_s11   <= slot_side(pipe.s[10]);
    far_s11    <= s10_far;
    placed_s11 <= placed_window(pipe.s[10].offset, pipe.s[10].side);
  end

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

  // Apply the slot's level to its side; only the old count matters to the cache. The bitmap is
  // ranked in the window that the level would place on an empty side.
  assign s11_rotation = (FAR_LEVELS && op_row_s11.total == '0) ? placed_s11[WIN_BUCKET_W-1:0]
                      : op_row_s11.win_bucket[WIN_BUCKET_W-1:0];

  gob_topn_update #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_update (
      .row          (op_row_s11),
      .row_live     (op_live_s11),
      .row_tail     (op_tail_s11),
      .slot_base    (base_s11),
      .tail_pos     (op_tail_pos_s11),
      .op_pos       (op_pos_s11),
      .op_place_pos (op_place_pos_s11),
      .lane_rank    (lane_rank_s11),
      .own_lane     (own_lane_s11),
      .op           (op_s11),
      .side         (side_s11),
      .offset       (offset_s11),
      .offset_far   (far_s11),
      .offset_placed(placed_s11),
      .old_count    (level.old_level.count),
      .new_level    (level.new_level),
      .pre_rank_bits(pre_rank_bits),
      .refill_bits  (refill_bits),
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


endmodule
