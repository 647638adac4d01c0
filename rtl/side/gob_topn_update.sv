// Cache operation and refill append of one side

module gob_topn_update
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  gob_topn_row_t                  row,
    input  logic                           op,
    input  logic                           side,
    input  logic          [  OFFSET_W-1:0] offset,
    input  logic          [     CNT_W-1:0] old_count,
    input  gob_level_t                     new_level,
    input  logic          [ WIN_TICKS-1:0] rank_bits,
    input  logic                           refill_valid,
    input  logic          [LVL_RROW_W-1:0] refill_rrow,
    input  gob_level_t                     refill_lane [LVL_PER_ROW],
    output logic                           set_bit,
    output logic                           clear_bit,
    output gob_topn_row_t                  row_next,
    output logic          [    RING_W-1:0] tail_next
);

  localparam int unsigned CACHE = TOPN_CACHE;
  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned IDX_W = $clog2(CACHE);
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);
  localparam int unsigned STEPS = 3;

  gob_cache_t                          cache;
  logic             [WIN_BUCKET_W-1:0] rotation;
  logic             [      RING_W-1:0] op_rank;
  logic             [      RING_W-1:0] entry_rank       [CACHE];
  logic             [       CACHE-1:0] live;
  logic             [       CACHE-1:0] hit;
  logic             [       CACHE-1:0] better;
  logic             [       IDX_W-1:0] hit_pos;
  logic             [      USED_W-1:0] insert_pos;
  logic                                tail_valid;
  logic             [      RING_W-1:0] tail_rank;
  logic                                complete;
  logic                                in_cache;
  logic                                creates;
  logic                                empties;
  logic                                changes;
  logic                                do_insert;
  logic                                do_remove;
  logic                                do_update;

  gob_cache_entry_t                    op_entry;
  gob_cache_entry_t                    after_op         [CACHE];
  logic             [      USED_W-1:0] used_op;
  logic             [     TOTAL_W-1:0] total_op;

  logic             [      RING_W-1:0] lane_rank        [LANES];
  logic             [      RING_W-1:0] row_first_rank;
  logic             [       LANES-1:0] lane_eligible;
  gob_cache_entry_t                    lane_entry       [LANES];
  logic                                gap;
  gob_cache_entry_t                    ordered_entry    [LANES];
  logic             [       LANES-1:0] ordered_eligible;
  logic             [  LANE_CNT_W-1:0] ordered_before   [LANES];
  logic             [  LANE_CNT_W-1:0] appended;
  logic             [       STEPS-1:0] step_ok;
  logic             [      USED_W-1:0] step_count       [STEPS];
  gob_cache_entry_t                    step_entry       [STEPS] [CACHE];
  logic             [      RING_W-1:0] step_tail        [STEPS];
  logic             [      USED_W-1:0] chosen_count;
  gob_cache_entry_t                    chosen_entry     [CACHE];
  logic             [      RING_W-1:0] chosen_tail;

  assign cache    = row.cache;
  assign rotation = row.win_bucket[WIN_BUCKET_W-1:0];

  // Classify the level operation
  assign creates   = op && old_count == '0 && new_level.count != '0;
  assign empties   = op && old_count != '0 && new_level.count == '0;
  assign changes   = op && old_count != '0 && new_level.count != '0;
  assign set_bit   = creates;
  assign clear_bit = empties;

  // Compare the level with every cached entry
  assign op_rank = rank_of_ring(offset[RING_W-1:0], rotation, side);

  always_comb begin
    hit_pos = '0;
    for (int unsigned k = 0; k < CACHE; k++) begin
      entry_rank[k] = rank_of_ring(cache.entry[k].offset[RING_W-1:0], rotation, side);
      live[k]       = USED_W'(k) < cache.used;
      hit[k]        = live[k] && cache.entry[k].offset == offset;
      better[k]     = live[k] && entry_rank[k] < op_rank;
      if (hit[k]) begin
        hit_pos = IDX_W'(k);
      end
    end
  end

  assign in_cache   = |hit;
  assign insert_pos = USED_W'(unsigned'($countones(better)));
  assign complete   = TOTAL_W'(cache.used) == row.total;
  assign tail_valid = cache.used != '0;

  // Find the rank of the last cached level
  always_comb begin
    tail_rank = '0;
    for (int unsigned k = 0; k < CACHE; k++) begin
      if (USED_W'(k + 1) == cache.used) begin
        tail_rank = entry_rank[k];
      end
    end
  end

  // A new level past the tail of a partial cache is left to the refill append
  assign do_insert = creates && insert_pos < USED_W'(CACHE)
                  && (complete || (tail_valid && op_rank < tail_rank));
  assign do_remove = empties && in_cache;
  assign do_update = changes && in_cache;

  assign op_entry.offset = offset;
  assign op_entry.qty = new_level.qty;
  assign op_entry.count = new_level.count;

  // Apply one insert, remove or update
  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      after_op[k] = cache.entry[k];
    end
    used_op = cache.used;
    if (do_insert) begin
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (USED_W'(k) == insert_pos) begin
          after_op[k] = op_entry;
        end else if (USED_W'(k) > insert_pos) begin
          after_op[k] = cache.entry[(k+CACHE-1)%CACHE];
        end
      end
      used_op = (cache.used == USED_W'(CACHE)) ? cache.used : cache.used + 1'b1;
    end else if (do_remove) begin
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (IDX_W'(k) >= hit_pos) begin
          after_op[k] = (k + 1 < CACHE) ? cache.entry[(k+1)%CACHE] : '0;
        end
      end
      used_op = cache.used - 1'b1;
    end else if (do_update) begin
      after_op[hit_pos] = op_entry;
    end
  end

  // Count the levels of the side
  always_comb begin
    total_op = row.total;
    if (creates) begin
      total_op = row.total + 1'b1;
    end else if (empties) begin
      total_op = row.total - 1'b1;
    end
  end

  // Rank every lane of the refill row and patch in this slot's own level
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_rank[lane] = rank_of_ring({refill_rrow, LVL_SLOT_W'(lane)}, rotation, side);
      lane_eligible[lane]     = rank_bits[lane_rank[lane]]
                             && (!tail_valid || lane_rank[lane] > tail_rank);
      lane_entry[lane].offset = offset_of_ring({refill_rrow, LVL_SLOT_W'(lane)}, row.win_bucket);
      lane_entry[lane].qty = refill_lane[lane].qty;
      lane_entry[lane].count = refill_lane[lane].count;
      if (op && offset[RING_W-1:0] == {refill_rrow, LVL_SLOT_W'(lane)}) begin
        lane_entry[lane].qty   = new_level.qty;
        lane_entry[lane].count = new_level.count;
      end
    end
  end

  assign row_first_rank = {lane_rank[0][RING_W-1:LVL_SLOT_W], {LVL_SLOT_W{1'b0}}};

  // Refuse a row that does not follow the tail directly
  always_comb begin
    gap = 1'b0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (rank_bits[rank] && RING_W'(rank) < row_first_rank
          && (!tail_valid || RING_W'(rank) > tail_rank)) begin
        gap = 1'b1;
      end
    end
  end


  // Put the lanes in rank order, bids from the top lane
  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      if (side == SIDE_ASK) begin
        ordered_eligible[index] = lane_eligible[index];
        ordered_entry[index]    = lane_entry[index];
      end else begin
        ordered_eligible[index] = lane_eligible[LANES-1-index];
        ordered_entry[index]    = lane_entry[LANES-1-index];
      end
    end
    for (int unsigned index = 0; index < LANES; index++) begin
      ordered_before[index] =
          LANE_CNT_W'(unsigned'($countones(ordered_eligible & ((LANES'(1'b1) << index) - 1'b1))));
    end
  end

  assign appended = LANE_CNT_W'(unsigned'($countones(ordered_eligible)));

  // Prepare the append for each cache size the operation can leave (one less, the same, one
  // more), so that only a late select waits for the operation's compares
  always_comb begin
    for (int choice = 0; choice < int'(STEPS); choice++) begin
      int base;
      base = int'(cache.used) + choice - 1;
      step_ok[choice]    = refill_valid && !gap && base >= 0 && base < int'(CACHE)
                      && int'(total_op) > base;
      step_count[choice] = '0;
      if (step_ok[choice]) begin
        step_count[choice] = (int'(appended) > int'(CACHE) - base)
                           ? USED_W'(unsigned'(int'(CACHE) - base)) : USED_W'(appended);
      end
      step_tail[choice] = '0;
      for (int k = 0; k < int'(CACHE); k++) begin
        step_entry[choice][k] = '0;
        for (int unsigned index = 0; index < LANES; index++) begin
          if (ordered_eligible[index] && base + int'(ordered_before[index]) == k) begin
            step_entry[choice][k] = ordered_entry[index];
          end
        end
      end
      for (int unsigned index = 0; index < LANES; index++) begin
        if (ordered_eligible[index]
            && int'(ordered_before[index]) + 1 == int'(step_count[choice])) begin
          step_tail[choice] = ordered_entry[index].offset[RING_W-1:0];
        end
      end
      if (step_count[choice] == '0) begin
        for (int k = 0; k < int'(CACHE); k++) begin
          if (base == k + 1) begin
            step_tail[choice] = after_op[k].offset[RING_W-1:0];
          end
        end
      end
    end
  end

  // Pick the prepared append: one less after a removal, one more after an insert with room
  always_comb begin
    if (do_remove) begin
      chosen_count = step_count[0];
      chosen_entry = step_entry[0];
      chosen_tail  = step_tail[0];
    end else if (do_insert && cache.used != USED_W'(CACHE)) begin
      chosen_count = step_count[2];
      chosen_entry = step_entry[2];
      chosen_tail  = step_tail[2];
    end else begin
      chosen_count = step_count[1];
      chosen_entry = step_entry[1];
      chosen_tail  = step_tail[1];
    end
  end

  // Append the levels that come next, as far as the cache has room
  always_comb begin
    row_next            = row;
    row_next.total      = total_op;
    row_next.cache.used = used_op + chosen_count;
    for (int unsigned k = 0; k < CACHE; k++) begin
      row_next.cache.entry[k] = (USED_W'(k) < used_op) ? after_op[k] : chosen_entry[k];
    end
  end

  assign tail_next = chosen_tail;

endmodule
