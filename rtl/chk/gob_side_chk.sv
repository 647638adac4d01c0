// Side stage checks

module gob_side_chk
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_done,
    input logic                           read_valid,
    input logic                           op,
    input logic                           side,
    input logic          [  OFFSET_W-1:0] offset,
    input logic                           in_far,
    input logic          [     CNT_W-1:0] level_count,
    input gob_topn_row_t                  row,
    input logic          [TOPN_CACHE-1:0] row_live,
    input logic          [  OFFSET_W-1:0] row_tail_kept,
    input gob_tail_pos_t                  tail_pos,
    input gob_topn_row_t                  row_next,
    input logic          [  OFFSET_W-1:0] tail_next,
    input gob_tail_pos_t                  tail_pos_next,
    input logic          [ WIN_TICKS-1:0] rank_bits,
    input logic                           refill_req,
    input logic                           refill_gnt,
    input logic          [LVL_RROW_W-1:0] refill_rrow,
    input logic                           view_valid,
    input logic          [           1:0] view_mask,
    input logic                           pull_wait,
    input logic                           pull_req,
    input logic                           pull_side,
    input logic                           pull_second_req,
    input logic          [  OFFSET_W-1:0] pull_second_from,
    input logic          [           1:0] hold,
    input logic                           publish_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           publish_merge,
    input logic                           merge_held_s11,
    input logic                           publish_quiet,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           publish_side,
    input logic          [   TOTAL_W-1:0] publish_total,
    input logic          [   TOTAL_W-1:0] kept_total      [2],
    input logic          [    USED_W-1:0] shown_used      [2],
    input logic                           fill_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           fill_level_op,
    input logic                           fill_side,
    input logic          [    USED_W-1:0] fill_before_used,
    input gob_topn_row_t                  fill_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input gob_tail_pos_t                  fill_tail_pos,
    input logic          [ WIN_TICKS-1:0] fill_rank_bits,
    input logic                           release_s11,
    input logic                           release_side,
    input logic          [  OFFSET_W-1:0] release_from,
    /* verilator lint_off UNUSEDSIGNAL */
    input gob_topn_row_t                  release_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ WIN_TICKS-1:0] release_bits,
    /* verilator lint_off UNUSEDSIGNAL */
    input gob_topn_row_t                  kept_row        [2],
    input logic                           publish_owed
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [ OFFSET_W-1:0] entry_key          [TOPN_CACHE];
  logic                 sorted;
  logic                 marked;
  logic [  TOTAL_W-1:0] occupied;
  logic [  TOTAL_W-1:0] window_ahead;
  logic [  TOTAL_W-1:0] window_cached;
  logic [  TOTAL_W-1:0] shown_needed;
  logic                 window_past_tail;
  logic                 far_short;
  logic [ OFFSET_W-1:0] row_tail;
  logic [  TOTAL_W-1:0] side_total         [         2];
  logic [  TOTAL_W-1:0] side_needed        [         2];
  logic [          1:0] side_short;
  logic                 fill_sorted;
  logic                 fill_marked;
  logic [  TOTAL_W-1:0] fill_window_cached;
  logic [  TOTAL_W-1:0] fill_window_ahead;
  logic [  TOTAL_W-1:0] fill_window_levels;
  logic [  TOTAL_W-1:0] fill_window_due;
  logic                 fill_head;
  logic [   USED_W-1:0] fill_reserved;
  logic                 release_s12;
  logic                 release_side_s12;
  logic [WIN_TICKS-1:0] release_rank_bits;
  logic [  TOTAL_W-1:0] release_cached;
  logic [  TOTAL_W-1:0] release_ahead;
  logic [  TOTAL_W-1:0] release_levels;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 merge_held;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TOTAL_W-1:0] fill_needed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check order and bitmap marks of the cached levels
  always_comb begin
    sorted = 1'b1;
    marked = 1'b1;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      entry_key[k] = key_of(row_next.cache.entry[k].offset, side);
      if (USED_W'(k) < row_next.cache.used) begin
        if (in_window(row_next.cache.entry[k].offset, row_next.win_bucket)) begin
          marked = marked && rank_bits[rank_of_ring(row_next.cache.entry[k].offset[RING_W-1:0],
                                                    row_next.win_bucket[WIN_BUCKET_W-1:0], side)];
        end
        if (k > 0 && entry_key[k] <= entry_key[k-1]) begin
          sorted = 1'b0;
        end
      end
    end
  end

  // Count cached window levels
  assign window_cached = TOTAL_W'(row_next.cache.used) - far_count(
      row_next.win_bucket, row_next.cache
  );

  // Take the starting tail
  assign row_tail = tail_of(row.cache, '0);

  // Count window levels around the tail
  always_comb begin
    occupied         = TOTAL_W'(unsigned'($countones(rank_bits)));
    window_ahead     = '0;
    window_past_tail = 1'b0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (rank_bits[rank]) begin
        if (row_next.cache.used == '0 || past_tail(RING_W'(rank), tail_pos_next)) begin
          window_past_tail = 1'b1;
        end else begin
          window_ahead = window_ahead + 1'b1;
        end
      end
    end
    shown_needed = (row_next.total > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS)
                                                            : row_next.total;
    far_short = row_next.far_levels != '0
             && (!window_past_tail || (row_next.cache.used != '0 && tail_pos_next.above));
  end

  // Check the filled cache likewise
  assign fill_window_cached = TOTAL_W'(fill_row.cache.used) - far_count(
      fill_row.win_bucket, fill_row.cache
  );

  always_comb begin
    fill_sorted       = 1'b1;
    fill_marked       = 1'b1;
    fill_window_ahead = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < fill_row.cache.used) begin
        if (in_window(fill_row.cache.entry[k].offset, fill_row.win_bucket)) begin
          fill_marked = fill_marked && fill_rank_bits[rank_of_ring(
            fill_row.cache.entry[k].offset[RING_W-1:0],
            fill_row.win_bucket[WIN_BUCKET_W-1:0],
            fill_side
          )];
        end
        if (k > 0 && key_of(
                fill_row.cache.entry[k].offset, fill_side
            ) <= key_of(
                fill_row.cache.entry[k-1].offset, fill_side
            )) begin
          fill_sorted = 1'b0;
        end
      end
    end
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (fill_rank_bits[rank] && fill_row.cache.used != '0 && !past_tail(
              RING_W'(rank), fill_tail_pos
          )) begin
        fill_window_ahead = fill_window_ahead + 1'b1;
      end
    end
    fill_needed = (fill_row.total > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS) : fill_row.total;
  end

  // Size the window part and check the far head
  always_comb begin
    logic [TOTAL_W-1:0] capacity;
    fill_window_levels = TOTAL_W'(unsigned'($countones(fill_rank_bits)));
    fill_reserved = reserved_of(fill_row.far_above, fill_row.cached_above);
    capacity = TOTAL_W'(TOPN_CACHE) - TOTAL_W'(reserved_of(fill_row.far_above, '0));
    fill_window_due = (capacity < fill_window_levels) ? capacity : fill_window_levels;
    fill_head = fill_row.cached_above <= fill_row.cache.used
             && TOTAL_W'(fill_row.cached_above) <= fill_row.far_above
             && (USED_W + 1)'(fill_row.cache.used) + (USED_W + 1)'(fill_reserved)
                <= (USED_W + 1)'(TOPN_CACHE);
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < fill_row.cache.used
          && (USED_W'(k) < fill_row.cached_above) != better_than_window(
              fill_row.cache.entry[k].offset, fill_row.win_bucket, fill_side
          )) begin
        fill_head = 1'b0;
      end
    end
  end

  // Rank a release fill in the new window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_s12 <= 1'b0;
    end else begin
      release_s12 <= release_s11;
    end
  end

  always_ff @(posedge clk) begin
    release_side_s12 <= release_side;
  end

  always_comb begin
    release_rank_bits = '0;
    for (int unsigned ring = 0; ring < WIN_TICKS; ring++) begin
      release_rank_bits[rank_of_ring(RING_W'(ring), release_row.win_bucket[WIN_BUCKET_W-1:0],
                                     release_side_s12)] = release_bits[ring];
    end
    release_levels = TOTAL_W'(unsigned'($countones(release_bits)));
    release_cached = TOTAL_W'(release_row.cache.used) -
        far_count(release_row.win_bucket, release_row.cache);
    release_ahead = '0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (release_rank_bits[rank] && release_row.cache.used != '0 && !past_tail(
              RING_W'(rank),
              pos_of(
                  tail_of(release_row.cache, '0), release_row.win_bucket, release_side_s12)
          )) begin
        release_ahead = release_ahead + 1'b1;
      end
    end
  end

  // End the walk once and keep slots out of it
  a_init_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_no_slot_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !read_valid);

  // Check the cache after the loop
  a_cache_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> row_next.cache.used <= USED_W'(TOPN_CACHE)
        && TOTAL_W'(row_next.cache.used) <= row_next.total);
  a_cache_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> sorted && marked);
  a_cache_best :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> window_ahead == window_cached);
  a_far_above_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> row_next.far_above <= row_next.far_levels
        && row_next.cached_above <= row_next.cache.used
        && TOTAL_W'(row_next.cached_above) <= row_next.far_above);
  a_total_matches_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> occupied + row_next.far_levels == row_next.total);

  // Check the own level's bitmap bit
  a_bit_follows_level :
  assert property (@(posedge clk) disable iff (!rst_n) op && !in_far |-> rank_bits[rank_of_ring(
      offset[RING_W-1:0], row_next.win_bucket[WIN_BUCKET_W-1:0], side
  )] == (level_count != '0));

  // Check the kept tail
  a_tail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used != '0
    |-> tail_next == row_next.cache.entry[row_next.cache.used-1'b1].offset);

  // Move the window only for the first level of an empty side, and keep far levels outside it
  if (FAR_LEVELS) begin : g_far
    a_window_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      op && row.total != '0 |-> row_next.win_bucket == row.win_bucket);
    a_window_placed :
    assert property (@(posedge clk) disable iff (!rst_n)
      op && row.total == '0 && row_next.total != '0
      |-> row_next.win_bucket == placed_window(
        offset, side
    ) && !in_far);
    a_far_outside :
    assert property (@(posedge clk) disable iff (!rst_n) op && in_far |-> !in_window(
        offset, row.win_bucket
    ));
  end else begin : g_no_far
    a_window_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      op |-> row_next.win_bucket == row.win_bucket);
    a_no_far :
    assert property (@(posedge clk) disable iff (!rst_n)
      !in_far && !pull_req && !pull_wait
      && (!op || (row_next.far_levels == '0 && offset < OFFSET_W'(WIN_TICKS))));
  end

  // Check the starting row
  a_base_known :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> !$isunknown(
      row.base
  ) && !$isunknown(
      row_next.base
  ));
  a_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> TOTAL_W'(row.cache.used) <= row.total && row.far_levels <= row.total
        && row.far_above <= row.far_levels);

  // Owe views only where far pulls exist
  a_owed_far :
  assert property (@(posedge clk) disable iff (!rst_n) publish_op |-> FAR_LEVELS || !publish_owed);

  // Check the tail places and live mask prepared around the loop
  a_tail_rank_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row.cache.used != '0 |-> tail_pos == pos_of(
      row_tail, row.win_bucket, side
  ));
  a_live_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> row_live == live_of(
      row.cache.used
  ) && (row.cache.used == '0 || row_tail_kept == row_tail));
  a_tail_rank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used != '0
    |-> tail_pos_next == pos_of(
      tail_next, row_next.win_bucket, side
  ));

  // Find short views after S12
  always_comb begin
    for (int unsigned other = 0; other < 2; other++) begin
      side_total[other] = (publish_op && publish_side == 1'(other)) ? publish_total
                                                                   : kept_total[other];
      side_needed[other] = (side_total[other] > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS)
                                                                       : side_total[other];
      side_short[other] = TOTAL_W'(shown_used[other]) < side_needed[other];
    end
  end

  // Check that a published view shows min(TOPN_LEVELS, levels of the side) levels, and that a
  // slot that leaves its own view short asks for a pull
  a_view_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    view_valid |-> (view_mask & side_short) == 2'b00);
  always_ff @(posedge clk) begin
    merge_held <= merge_held_s11;
  end

  if (FAR_LEVELS) begin : g_short_pulls
    a_short_pulls :
    assert property (@(posedge clk) disable iff (!rst_n)
      publish_op && side_short[publish_side] |-> pull_req);

    // A merge that leaves its held view short holds it again with another pull
    a_merge_holds_short :
    assert property (@(posedge clk) disable iff (!rst_n)
      publish_merge && !publish_quiet && (publish_owed || merge_held) && side_short[publish_side]
      |-> hold[publish_side] && pull_req && pull_side == publish_side);
  end else begin : g_short_none
    a_refill_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_level_op |-> TOTAL_W'(fill_row.cache.used) >= fill_needed);
  end

  // Check the filled cache: price order, marked and best window levels, exactly cached_above far
  // levels above the window first, and entries with reserved places within eight and the total
  a_fill_best :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op |-> fill_sorted && fill_marked && fill_window_ahead == fill_window_cached && fill_head
             && TOTAL_W'(fill_row.cache.used) + TOTAL_W'(fill_reserved) <= fill_row.total);

  // Check the window part of a level operation or merge: at most min(K, W) levels, and exactly
  // that many while the entries and reserved places make fewer than TOPN_LEVELS. Past that the
  // part may run up to 8 - TOPN_LEVELS short, because the prediction can miss a level.
  a_window_part :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op |-> fill_window_cached <= fill_window_due
             && (fill_window_cached == fill_window_due
                 || TOTAL_W'(fill_row.cache.used) + TOTAL_W'(fill_reserved)
                    >= TOTAL_W'(TOPN_LEVELS)));

  // Check that a release fill caches the best min(8, W) levels of the new window
  a_release_part :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_s12 |-> release_row.cache.used <= USED_W'(TOPN_CACHE)
                 && release_ahead == release_cached
                 && release_cached == ((release_levels < TOTAL_W'(TOPN_CACHE)) ?
                                       release_levels : TOTAL_W'(TOPN_CACHE)));

  // Check the filled tail's place
  a_fill_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op && fill_row.cache.used != '0
    |-> fill_tail_pos == pos_of(
      fill_row.cache.entry[fill_row.cache.used-1'b1].offset, fill_row.win_bucket, fill_side
  ));

  // Check that the engine's release list starts at the pull point of the S11 row. The RTL
  // takes that point from the same function, so whether the list follows it is checked only
  // through the counts of a_release_part.
  a_release_from :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_s11 |-> release_from == pull_point_of(
      row, release_side
  ));

  // Note a cache that misses window levels with its tail not below the window and no place
  // reserved. With more than eight far levels above the window, all eight cached, the first
  // missing level is far and is still noted, which is harmless because such a view is full.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_missing_first(input gob_topn_row_t check_row,
                                                input logic check_side);
    logic          [TOTAL_W-1:0] cached_window;
    gob_tail_pos_t               check_tail;
    cached_window = TOTAL_W'(check_row.cache.used) -
        far_count(check_row.win_bucket, check_row.cache);
    check_tail = '{above: 1'b0, below: 1'b0, rank: '0};
    if (check_row.cache.used != '0) begin
      check_tail = pos_of(tail_of(check_row.cache, '0), check_row.win_bucket, check_side);
    end
    return cached_window < check_row.total - check_row.far_levels && !check_tail.below
        && reserved_of(
        check_row.far_above, check_row.cached_above
    ) == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check that a held view misses no window level first, unless it is owed from an earlier
  // hold, and that no view is held without far levels
  for (genvar held_side = 0; held_side < 2; held_side++) begin : g_held_far
    if (FAR_LEVELS) begin : g_wait_far
      logic own;
      assign own = publish_op && publish_side == 1'(unsigned'(held_side));
      a_held_far :
      assert property (@(posedge clk) disable iff (!rst_n)
        hold[held_side] && !(own && publish_owed) |-> !window_missing_first(
          own ? fill_row : kept_row[held_side], 1'(unsigned'(held_side))
      ));
    end else begin : g_wait_none
      a_never_held :
      assert property (@(posedge clk) disable iff (!rst_n) !hold[held_side]);
    end
  end

  // The level store serves every refill row in the cycle it is asked for
  a_refill_granted :
  assert property (@(posedge clk) disable iff (!rst_n) refill_req |-> refill_gnt);

  // Check known requests, the view mask and pulls beside waits
  a_refill_known :
  assert property (@(posedge clk) disable iff (!rst_n) refill_req |-> !$isunknown(refill_rrow));
  a_view_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      view_valid
  ) && (view_valid == (view_mask != 2'b00)));
  a_wait_with_pull :
  assert property (@(posedge clk) disable iff (!rst_n) pull_wait |-> pull_req);

  // Name every held view in a pull request of the same cycle
  for (genvar held_side = 0; held_side < 2; held_side++) begin : g_hold_named
    a_hold_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold[held_side] |-> (pull_req && pull_side == 1'(unsigned'(held_side)))
                       || (pull_second_req && pull_side != 1'(unsigned'(held_side))));
  end
  a_second_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    pull_second_req |-> pull_req && pull_wait && hold == 2'b11 && !$isunknown(
      pull_second_from
  ));

  // Cover short caches, short views, appends and far shortfalls
  c_cache_short :
  cover property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used < USED_W'(TOPN_CACHE)
       && TOTAL_W'(row_next.cache.used) < row_next.total);
  c_view_short :
  cover property (@(posedge clk) disable iff (!rst_n)
    op && TOTAL_W'(row_next.cache.used) < shown_needed);
  c_fill_appends :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_op && fill_row.cache.used > fill_before_used);
  c_far_short :
  cover property (@(posedge clk) disable iff (!rst_n) op && far_short);

endmodule
