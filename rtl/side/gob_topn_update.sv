// Cache operation and refill append of one side

module gob_topn_update
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  gob_topn_row_t                   row,
    input  logic          [ TOPN_CACHE-1:0] row_live,
    input  logic          [   OFFSET_W-1:0] row_tail,
    input  logic          [    PRICE_W-1:0] slot_base,
    input  gob_tail_pos_t                   tail_pos,
    input  gob_tail_pos_t                   op_pos,
    input  gob_tail_pos_t                   op_place_pos,
    input  logic          [     RING_W-1:0] lane_rank    [LVL_PER_ROW],
    input  logic          [LVL_PER_ROW-1:0] own_lane,
    input  logic                            op,
    input  logic                            side,
    input  logic          [   OFFSET_W-1:0] offset,
    input  logic                            offset_far,
    input  logic          [   BUCKET_W-1:0] offset_placed,
    input  logic          [      CNT_W-1:0] old_count,
    input  gob_level_t                      new_level,
    input  logic          [  WIN_TICKS-1:0] pre_rank_bits,
    input  logic          [LVL_PER_ROW-1:0] refill_bits,
    input  logic                            refill_valid,
    input  logic          [ LVL_RROW_W-1:0] refill_rrow,
    input  gob_level_t                      refill_lane  [LVL_PER_ROW],
    input  logic                            merge,
    input  logic                            zero,
    input  gob_pulled_t   [PULL_LEVELS-1:0] merge_level,
    input  logic          [   OFFSET_W-1:0] merge_from,
    input  logic                            refused,
    output logic                            in_far,
    output logic                            set_bit,
    output logic                            clear_bit,
    output logic          [   BUCKET_W-1:0] win_next,
    output gob_topn_row_t                   row_next,
    output logic          [ TOPN_CACHE-1:0] live_next,
    output logic          [   OFFSET_W-1:0] tail_next,
    output gob_tail_pos_t                   tail_pos_next
);

  localparam int unsigned CACHE = TOPN_CACHE;
  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);
  localparam int unsigned STEPS = 3;

  gob_cache_t                         cache;
  logic             [   BUCKET_W-1:0] win_bucket;
  logic             [   OFFSET_W-1:0] entry_key            [      CACHE];
  logic             [   OFFSET_W-1:0] op_key;
  logic             [   OFFSET_W-1:0] tail_offset;
  logic             [   OFFSET_W-1:0] tail_key;
  logic                               placing;
  logic                               window_between;
  logic                               appends_next;
  logic             [     USED_W-1:0] reserved;
  logic             [       USED_W:0] conceptual;
  logic                               full;
  logic             [   OFFSET_W-1:0] head_offset;
  logic             [   OFFSET_W-1:0] head_key;
  logic                               op_above;
  logic                               head_insert;
  logic                               head_remove;
  logic                               virtual_add;
  logic                               drop_last;
  logic                               grows;
  logic             [     USED_W-1:0] cached_op;
  logic             [     USED_W-1:0] reserved_op;
  logic                               before_better;
  logic                               window_past_tail;
  gob_tail_pos_t                      op_tail_pos;
  logic             [      CACHE-1:0] live;
  logic             [      CACHE-1:0] hit;
  logic             [      CACHE-1:0] better;
  logic             [      CACHE-1:0] from_hit;
  logic                               tail_valid;
  logic                               complete;
  logic                               in_cache;
  logic                               creates;
  logic                               empties;
  logic                               changes;
  logic                               do_insert;
  logic                               do_remove;

  gob_cache_entry_t                   op_entry;
  gob_cache_entry_t                   insert_entry         [      CACHE];
  gob_cache_entry_t                   remove_entry         [      CACHE];
  gob_cache_entry_t                   stay_entry           [      CACHE];
  logic             [      CACHE-1:0] insert_live;
  logic             [      CACHE-1:0] remove_live;
  logic             [    TOTAL_W-1:0] total_op;
  logic             [    TOTAL_W-1:0] far_op;
  logic             [    TOTAL_W-1:0] far_above_op;

  logic             [     RING_W-1:0] row_first_rank;
  logic             [      LANES-1:0] lane_bit;
  logic             [      LANES-1:0] lane_eligible;
  logic             [ LVL_RROW_W-1:0] row_rank_row;
  logic             [ LVL_RROW_W-1:0] tail_rank_row;
  logic             [      LANES-1:0] index_past;
  logic             [     RING_W-1:0] own_rank;
  logic                               own_kept;
  gob_cache_entry_t                   lane_entry           [      LANES];
  logic                               gap;
  gob_cache_entry_t                   ordered_entry        [      LANES];
  logic             [     RING_W-1:0] ordered_rank         [      LANES];
  logic             [      LANES-1:0] ordered_eligible;
  logic             [ LANE_CNT_W-1:0] ordered_before       [      LANES];
  logic             [ LANE_CNT_W-1:0] appended;
  logic             [      STEPS-1:0] step_ok;
  logic             [     USED_W-1:0] step_count           [      STEPS];
  logic             [     USED_W-1:0] step_used            [      STEPS];
  logic             [      CACHE-1:0] step_live            [      STEPS];
  gob_cache_entry_t                   step_entry           [      STEPS] [CACHE];
  logic             [   OFFSET_W-1:0] last_offset;
  logic                               last_better;
  logic                               last_hit;
  logic             [   OFFSET_W-1:0] before_offset;
  gob_tail_pos_t                      before_pos;
  logic             [   OFFSET_W-1:0] kept_tail            [      STEPS];
  gob_tail_pos_t                      kept_tail_pos        [      STEPS];
  logic             [   OFFSET_W-1:0] step_tail            [      STEPS];
  gob_tail_pos_t                      step_tail_pos        [      STEPS];
  logic             [     USED_W-1:0] chosen_used;
  logic             [      CACHE-1:0] chosen_live;
  logic             [   OFFSET_W-1:0] chosen_tail;
  gob_tail_pos_t                      chosen_tail_pos;
  gob_topn_row_t                      row_op;

  logic                               keep_ok;
  logic             [     USED_W-1:0] keep_count;
  logic             [      CACHE-1:0] keep_live;
  logic             [   OFFSET_W-1:0] keep_tail;
  gob_tail_pos_t                      keep_tail_pos;
  gob_topn_row_t                      row_keep;

  logic                               merge_append;
  logic                               merge_head;
  logic                               head_follows;
  logic             [PULL_LEVELS-1:0] head_ok;
  logic             [     USED_W-1:0] head_count;
  gob_cache_t                         head_merged;
  logic             [   OFFSET_W-1:0] head_merged_tail;
  gob_tail_pos_t                      head_merged_tail_pos;
  logic                               merge_follows;
  logic             [PULL_LEVELS-1:0] merge_ok;
  logic             [     USED_W-1:0] merge_before         [PULL_LEVELS];
  logic             [     USED_W-1:0] merge_room;
  logic             [     USED_W-1:0] merge_count;
  logic             [      CACHE-1:0] merged_live;
  gob_cache_t                         merged;
  logic             [   OFFSET_W-1:0] merged_tail;
  gob_tail_pos_t                      merged_tail_pos;

  assign cache      = row.cache;
  assign win_bucket = row.win_bucket;

  // Classify the level operation
  assign creates    = op && old_count == '0 && new_level.count != '0;
  assign empties    = op && old_count != '0 && new_level.count == '0;
  assign changes    = op && old_count != '0 && new_level.count != '0;

  // Place the window of an empty side around its first level; a level elsewhere is far
  assign placing    = FAR_LEVELS && row.total == '0;
  assign in_far     = FAR_LEVELS && !placing && offset_far;
  assign win_next   = (placing && creates) ? offset_placed : win_bucket;
  assign set_bit    = creates && !in_far;
  assign clear_bit  = empties && !in_far;

  // Compare the level with every cached entry by price
  assign op_key     = key_of(offset, side);

  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      entry_key[k] = key_of(cache.entry[k].offset, side);
      live[k]      = row_live[k];
      hit[k]       = live[k] && cache.entry[k].offset == offset;
      better[k]    = live[k] && entry_key[k] < op_key;
    end
  end

  // Mark the hit and every entry behind it
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned k = 0; k < CACHE; k++) begin
      seen        = seen || hit[k];
      from_hit[k] = seen;
    end
  end

  assign in_cache = |hit;
  assign tail_valid = live[0];
  assign tail_offset = tail_valid ? row_tail : '0;

  assign tail_key = key_of(tail_offset, side);

  // Count the reserved places with the cached levels. The cache holds every level of the side
  // when that count reaches the total, and it is full at eight.
  assign reserved = reserved_of(row.far_above, row.cached_above);
  assign conceptual = (USED_W + 1)'(cache.used) + (USED_W + 1)'(reserved);
  assign full = conceptual >= (USED_W + 1)'(CACHE);
  assign complete = TOTAL_W'(conceptual) == row.total;

  // Find the last cached far level above the window
  assign head_offset = offset_at(cache, row.cached_above, '0);

  assign head_key = key_of(head_offset, side);

  // Note a window level between a window tail and the new level, from the bitmap before the
  // operation so that the level's own bit stays off this path
  always_comb begin
    window_between = 1'b0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (pre_rank_bits[rank] && (!tail_valid || tail_pos.above || RING_W'(rank) > tail_pos.rank)
          && RING_W'(rank) < op_pos.rank) begin
        window_between = 1'b1;
      end
    end
  end

  // A new window level right behind a window tail, or ahead of every window level when no
  // window level is cached, is the next window level. It becomes the tail, so no refill lane is
  // appended behind it in the same slot.
  assign appends_next = FAR_LEVELS && !placing && !in_far
                     && (!tail_valid || (!tail_pos.below
                                         && (tail_pos.above || op_pos.rank > tail_pos.rank)))
                     && !window_between;

  // A far level above the window goes into the cache only ahead of the last cached one, or
  // when no place is reserved. Otherwise it is only counted, and its place is reserved.
  assign op_above = in_far && op_pos.above;
  assign head_insert = creates && op_above
                    && ((row.cached_above != '0 && op_key < head_key)
                        || (reserved == '0 && row.cached_above < USED_W'(CACHE)));
  assign head_remove = empties && op_above && in_cache;
  assign virtual_add = creates && op_above && !head_insert;

  // Any other new level past the tail of a partial cache is left to the refill append or the
  // far pull. The cached levels are in price order, so better is a run from entry 0 and the
  // insert goes where it ends.
  assign do_insert = head_insert || (creates && !op_above
                  && ((tail_valid && op_key < tail_key) || (!full && (complete || appends_next))));
  assign do_remove = empties && in_cache;

  // Count the cached far levels above the window and the places reserved after the operation
  assign cached_op = row.cached_above
                   + USED_W'(head_insert && row.cached_above != USED_W'(CACHE))
                   - USED_W'(head_remove);
  assign reserved_op = reserved_of(far_above_op, cached_op);

  // An insert grows the cache while the reserved places leave room, and pushes the last entry
  // out otherwise. A new reserved place pushes the last entry out of a full cache.
  assign grows = (USED_W + 1)'(cache.used) + (USED_W + 1)'(reserved_op) < (USED_W + 1)'(CACHE);
  assign drop_last = virtual_add && cache.used != '0
                  && (USED_W + 1)'(cache.used) + (USED_W + 1)'(reserved_op) > (USED_W + 1)'(CACHE);

  assign op_entry.offset = offset;
  assign op_entry.qty = new_level.qty;
  assign op_entry.count = new_level.count;

  // Prepare the entries that each operation leaves in the cached part, so that the operation
  // only selects between finished rows
  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      insert_live[k]  = (k == 0) || live[(k+CACHE-1)%CACHE];
      remove_live[k]  = (k + 1 < CACHE) && live[(k+1)%CACHE];
      insert_entry[k] = cache.entry[k];
      if (!better[k] && (k == 0 || better[(k+CACHE-1)%CACHE])) begin
        insert_entry[k] = op_entry;
      end else if (!better[k]) begin
        insert_entry[k] = cache.entry[(k+CACHE-1)%CACHE];
      end
      remove_entry[k] = from_hit[k] ? cache.entry[(k+1)%CACHE] : cache.entry[k];
      stay_entry[k]   = (changes && hit[k]) ? op_entry : cache.entry[k];
    end
  end

  // Count the levels of the side and those in the far store
  always_comb begin
    total_op = row.total;
    far_op   = row.far_levels;
    if (creates) begin
      total_op = row.total + 1'b1;
    end else if (empties) begin
      total_op = row.total - 1'b1;
    end
    if (creates && in_far) begin
      far_op = row.far_levels + 1'b1;
    end else if (empties && in_far) begin
      far_op = row.far_levels - 1'b1;
    end
  end

  // Count the far levels on the better side of the window
  always_comb begin
    far_above_op = row.far_above;
    if (creates && in_far && op_pos.above) begin
      far_above_op = row.far_above + 1'b1;
    end else if (empties && in_far && op_pos.above) begin
      far_above_op = row.far_above - 1'b1;
    end
  end

  // Take the occupancy after the operation from the bits before it, which are ready ahead of the
  // loop, and the slot's own bit
  assign own_rank = op_tail_pos.rank;
  assign own_kept = !clear_bit;

  // Find the lanes past the tail from the place of the row against the tail's row, because the
  // lanes of one row hold consecutive ranks. This keeps the rank compares off the loop.
  assign row_rank_row = lane_rank[0][RING_W-1:LVL_SLOT_W];
  assign tail_rank_row = tail_pos.rank[RING_W-1:LVL_SLOT_W];

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      index_past[index] = !tail_valid || tail_pos.above
          || (!tail_pos.below && (row_rank_row > tail_rank_row || (row_rank_row == tail_rank_row
              && LVL_SLOT_W'(index) > tail_pos.rank[LVL_SLOT_W-1:0])));
    end
  end

  // Check every lane of the refill row past the tail and patch in this slot's own level
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_bit[lane] = own_lane[lane] ? (refill_bits[lane] || set_bit) && !clear_bit
                                      : refill_bits[lane];
      lane_eligible[lane] = lane_bit[lane] && index_past[(side==SIDE_ASK)?lane : LANES-1-lane];
      lane_entry[lane].offset = offset_of_ring({refill_rrow, LVL_SLOT_W'(lane)}, win_bucket);
      lane_entry[lane].qty = refill_lane[lane].qty;
      lane_entry[lane].count = refill_lane[lane].count;
      if (op && own_lane[lane] && !in_far) begin
        lane_entry[lane].qty   = new_level.qty;
        lane_entry[lane].count = new_level.count;
      end
    end
  end

  assign row_first_rank = {lane_rank[0][RING_W-1:LVL_SLOT_W], {LVL_SLOT_W{1'b0}}};

  // Refuse a row that does not follow the tail directly
  always_comb begin
    gap = set_bit && own_rank < row_first_rank && (!tail_valid || past_tail(own_rank, tail_pos));
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (pre_rank_bits[rank] && (own_kept || RING_W'(rank) != own_rank)
          && RING_W'(rank) < row_first_rank && (!tail_valid || past_tail(
              RING_W'(rank), tail_pos
          ))) begin
        gap = 1'b1;
      end
    end
  end

  // Note any window level past the tail, which a far level below the window may not pass
  always_comb begin
    window_past_tail = set_bit && (!tail_valid || past_tail(own_rank, tail_pos));
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (pre_rank_bits[rank] && (own_kept || RING_W'(rank) != own_rank)
          && (!tail_valid || past_tail(
              RING_W'(rank), tail_pos
          ))) begin
        window_past_tail = 1'b1;
      end
    end
  end


  // Put the lanes in rank order, bids from the top lane
  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      if (side == SIDE_ASK) begin
        ordered_eligible[index] = lane_eligible[index];
        ordered_entry[index]    = lane_entry[index];
        ordered_rank[index]     = lane_rank[index];
      end else begin
        ordered_eligible[index] = lane_eligible[LANES-1-index];
        ordered_entry[index]    = lane_entry[LANES-1-index];
        ordered_rank[index]     = lane_rank[LANES-1-index];
      end
    end
    for (int unsigned index = 0; index < LANES; index++) begin
      ordered_before[index] =
          LANE_CNT_W'(unsigned'($countones(ordered_eligible & ((LANES'(1'b1) << index) - 1'b1))));
    end
  end

  assign appended = LANE_CNT_W'(unsigned'($countones(ordered_eligible)));

  // Find the last two cached levels without waiting for the operation
  assign last_better = tail_valid && tail_key < op_key;
  assign last_hit    = tail_valid && tail_offset == offset;

  always_comb begin
    before_offset = '0;
    for (int unsigned k = 0; k + 1 < CACHE; k++) begin
      if (live[k] && !live[k+1]) begin
        before_offset = (k == 0) ? '0 : cache.entry[(k+CACHE-1)%CACHE].offset;
      end
    end
    if (live[CACHE-1]) begin
      before_offset = cache.entry[CACHE-2].offset;
    end
  end

  assign last_offset = tail_offset;
  assign before_pos = pos_of(before_offset, win_bucket, side);
  assign before_better = cache.used > USED_W'(1'b1) && key_of(before_offset, side) < op_key;
  assign op_tail_pos = placing ? op_place_pos : op_pos;

  // Take the tail that each operation leaves when nothing is appended. A removal of the tail
  // leaves the level before it, an insert behind the tail becomes the tail, and an insert into
  // a full cache pushes the old tail out.
  always_comb begin
    kept_tail[0]     = '0;
    kept_tail_pos[0] = '0;
    if (cache.used > USED_W'(1'b1)) begin
      kept_tail[0]     = (last_hit || drop_last) ? before_offset : last_offset;
      kept_tail_pos[0] = (last_hit || drop_last) ? before_pos : tail_pos;
    end
    kept_tail[1]     = '0;
    kept_tail_pos[1] = '0;
    if (tail_valid) begin
      kept_tail[1]     = last_offset;
      kept_tail_pos[1] = tail_pos;
      if (do_insert) begin
        kept_tail[1] = (cache.used == USED_W'(1'b1) || before_better) ? offset : before_offset;
        kept_tail_pos[1] = (cache.used == USED_W'(1'b1) || before_better) ? op_tail_pos
                                                                          : before_pos;
      end
    end
    kept_tail[2]     = (!tail_valid || last_better) ? offset : last_offset;
    kept_tail_pos[2] = (!tail_valid || last_better) ? op_tail_pos : tail_pos;
  end

  // Prepare the append for each cache size the operation can leave (one less, the same, one
  // more). The room left behind the reserved places selects late, from the operation's counts.
  always_comb begin
    for (int choice = 0; choice < int'(STEPS); choice++) begin
      int base;
      int room;
      base = int'(cache.used) + choice - 1;
      room = int'(CACHE) - int'(reserved_op) - base;
      step_ok[choice] = refill_valid && !gap && base >= 0 && room > 0
                     && int'(total_op) > base + int'(reserved_op)
                     && !(choice == 2 && appends_next);
      step_count[choice] = '0;
      if (step_ok[choice]) begin
        step_count[choice] = (int'(appended) > room) ? USED_W'(unsigned'(room)) : USED_W'(appended);
      end
      step_tail[choice] = '0;
      step_tail_pos[choice] = '0;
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
          step_tail[choice] = ordered_entry[index].offset;
          step_tail_pos[choice] = '{above: 1'b0, below: 1'b0, rank: ordered_rank[index]};
        end
      end
      if (step_count[choice] == '0) begin
        step_tail[choice] = kept_tail[choice];
        step_tail_pos[choice] = kept_tail_pos[choice];
      end
      step_used[choice] = USED_W'(unsigned'(base)) + step_count[choice];
      step_live[choice] = live_of(step_used[choice]);
    end
  end

  // Pick the prepared rows: one less after a removal or a push out by a new reserved place, one
  // more after an insert with room
  always_comb begin
    row_op              = row;
    row_op.base         = op ? slot_base : row.base;
    row_op.win_bucket   = win_next;
    row_op.total        = total_op;
    row_op.far_levels   = far_op;
    row_op.far_above    = far_above_op;
    row_op.cached_above = cached_op;
    if (do_remove) begin
      chosen_used = step_used[0];
      chosen_live = step_live[0];
      chosen_tail = step_tail[0];
      chosen_tail_pos = step_tail_pos[0];
      for (int unsigned k = 0; k < CACHE; k++) begin
        row_op.cache.entry[k] = remove_live[k] ? remove_entry[k] : step_entry[0][k];
      end
    end else if (drop_last) begin
      chosen_used = step_used[0];
      chosen_live = step_live[0];
      chosen_tail = step_tail[0];
      chosen_tail_pos = step_tail_pos[0];
      for (int unsigned k = 0; k < CACHE; k++) begin
        row_op.cache.entry[k] = step_live[0][k] ? cache.entry[k] : '0;
      end
    end else if (do_insert) begin
      chosen_used = grows ? step_used[2] : step_used[1];
      chosen_live = grows ? step_live[2] : step_live[1];
      chosen_tail = grows ? step_tail[2] : step_tail[1];
      chosen_tail_pos = grows ? step_tail_pos[2] : step_tail_pos[1];
      for (int unsigned k = 0; k < CACHE; k++) begin
        row_op.cache.entry[k] = insert_live[k] ? insert_entry[k] : step_entry[2][k];
      end
    end else begin
      chosen_used = step_used[1];
      chosen_live = step_live[1];
      chosen_tail = step_tail[1];
      chosen_tail_pos = step_tail_pos[1];
      for (int unsigned k = 0; k < CACHE; k++) begin
        row_op.cache.entry[k] = live[k] ? stay_entry[k] : step_entry[1][k];
      end
    end
    row_op.cache.used = chosen_used;
  end

  // Prepare the row that a far level refused by the far store leaves. It is the append alone,
  // so the refusal, which comes late in S11, only selects between two finished rows.
  always_comb begin
    keep_ok = refill_valid && !gap && !full && TOTAL_W'(conceptual) < row.total;
    keep_count = '0;
    if (keep_ok) begin
      keep_count = (int'(appended) > int'(CACHE) - int'(conceptual))
                 ? USED_W'(unsigned'(int'(CACHE) - int'(conceptual))) : USED_W'(appended);
    end
    keep_tail     = tail_valid ? last_offset : '0;
    keep_tail_pos = tail_valid ? tail_pos : '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (keep_count != '0 && ordered_eligible[index]
          && int'(ordered_before[index]) + 1 == int'(keep_count)) begin
        keep_tail     = ordered_entry[index].offset;
        keep_tail_pos = '{above: 1'b0, below: 1'b0, rank: ordered_rank[index]};
      end
    end
  end

  always_comb begin
    row_keep            = row;
    row_keep.base       = op ? slot_base : row.base;
    row_keep.cache.used = cache.used + keep_count;
    for (int unsigned k = 0; k < CACHE; k++) begin
      row_keep.cache.entry[k] = live[k] ? cache.entry[k] : step_entry[1][k];
    end
  end

  assign keep_live = live_of(row_keep.cache.used);

  // Take the pulled far levels that still follow the tail. A window level past the tail comes
  // before every far level below the window, so it stops them. A tail ahead of the offset the
  // levels follow may have lost levels in between to an insert, so the merge is dropped then,
  // and an empty cache takes only a pull from the end of the range.
  assign merge_follows = key_of(merge_from, side) <= (tail_valid ? tail_key : '0);

  always_comb begin
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      merge_ok[m] = merge && merge_follows && merge_level[m].valid && merge_level[m].value.count != '0
                 && !in_window(merge_level[m].offset, win_bucket) &&
          (!tail_valid || key_of(merge_level[m].offset, side) > tail_key) &&
          (!window_past_tail || better_than_window(merge_level[m].offset, win_bucket, side));
    end
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      merge_before[m] =
          USED_W'(unsigned'($countones(merge_ok & ((PULL_LEVELS'(1'b1) << m) - 1'b1))));
    end
  end

  assign merge_room = USED_W'(CACHE) - cache.used;
  assign merge_count = (USED_W'(unsigned'($countones(
      merge_ok
  ))) > merge_room) ? merge_room : USED_W'(unsigned'($countones(
      merge_ok
  )));

  always_comb begin
    merged          = cache;
    merged.used     = cache.used + merge_count;
    merged_tail     = tail_offset;
    merged_tail_pos = tail_pos;
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      if (merge_ok[m] && merge_before[m] < merge_room) begin
        merged.entry[cache.used+merge_before[m]].offset = merge_level[m].offset;
        merged.entry[cache.used+merge_before[m]].qty = merge_level[m].value.qty;
        merged.entry[cache.used+merge_before[m]].count = merge_level[m].value.count;
        merged_tail = merge_level[m].offset;
        merged_tail_pos = pos_of(merge_level[m].offset, win_bucket, side);
      end
    end
  end

  // Put pulled far levels above the window into the reserved places behind the last cached one,
  // and move the window levels back. A pull that started behind that level may have missed one
  // pushed out in between, so it is dropped then. The places hold room for every level taken, so
  // no window level is pushed out.
  assign merge_head   = merge && reserved != '0;
  assign head_follows = key_of(merge_from, side) <= ((row.cached_above != '0) ? head_key : '0);

  always_comb begin
    logic [USED_W-1:0] taken;
    logic [USED_W-1:0] place [PULL_LEVELS];
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      head_ok[m] = merge_head && head_follows && merge_level[m].valid
                && merge_level[m].value.count != '0
                && !in_window(merge_level[m].offset, win_bucket) &&
          better_than_window(merge_level[m].offset, win_bucket, side) &&
          (row.cached_above == '0 || key_of(merge_level[m].offset, side) > head_key);
    end
    taken = USED_W'(unsigned'($countones(head_ok)));
    head_count = (taken > reserved) ? reserved : taken;
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      place[m] = USED_W'(unsigned'($countones(head_ok & ((PULL_LEVELS'(1'b1) << m) - 1'b1))));
    end
    head_merged          = opened_at(cache, row.cached_above, head_count);
    head_merged.used     = cache.used + head_count;
    head_merged_tail     = tail_offset;
    head_merged_tail_pos = tail_pos;
    for (int unsigned m = 0; m < PULL_LEVELS; m++) begin
      if (head_ok[m] && place[m] < head_count) begin
        head_merged.entry[row.cached_above+place[m]] = '{
            offset: merge_level[m].offset,
            qty: merge_level[m].value.qty,
            count: merge_level[m].value.count
        };
        if (cache.used == row.cached_above) begin
          head_merged_tail     = merge_level[m].offset;
          head_merged_tail_pos = pos_of(merge_level[m].offset, win_bucket, side);
        end
      end
    end
  end

  assign merged_live  = live_of(merge_head ? head_merged.used : merged.used);

  // Append the refill row in a pull slot instead of merging when window levels follow the tail,
  // because no far level can come before them then
  assign merge_append = !merge_head && keep_ok && window_past_tail;

  // Choose between the level operation, the row of a refused level and the merge of a pull slot
  always_comb begin
    row_next      = row_op;
    live_next     = chosen_live;
    tail_next     = chosen_tail;
    tail_pos_next = chosen_tail_pos;
    if (FAR_LEVELS && refused) begin
      row_next      = row_keep;
      live_next     = keep_live;
      tail_next     = keep_tail;
      tail_pos_next = keep_tail_pos;
    end
    if (merge) begin
      row_next       = row;
      row_next.cache = merged;
      live_next      = merged_live;
      tail_next      = merged_tail;
      tail_pos_next  = merged_tail_pos;
      if (merge_head) begin
        row_next.cache        = head_merged;
        row_next.cached_above = row.cached_above + head_count;
        tail_next             = head_merged_tail;
        tail_pos_next         = head_merged_tail_pos;
      end
      if (merge_append) begin
        row_next      = row_keep;
        live_next     = keep_live;
        tail_next     = keep_tail;
        tail_pos_next = keep_tail_pos;
      end
    end
    if (zero) begin
      row_next      = '0;
      live_next     = '0;
      tail_next     = '0;
      tail_pos_next = '0;
    end
  end

endmodule
