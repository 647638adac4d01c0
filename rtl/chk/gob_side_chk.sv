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

  // Keys and window ranks of the cached levels after the slot
  always_comb begin
    sorted        = 1'b1;
    marked        = 1'b1;
    window_cached = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      entry_key[k] = key_of(row_next.cache.entry[k].offset, side);
      if (USED_W'(k) < row_next.cache.used) begin
        if (in_window(row_next.cache.entry[k].offset, row_next.win_bucket)) begin
          window_cached = window_cached + 1'b1;
          marked = marked && rank_bits[rank_of_ring(row_next.cache.entry[k].offset[RING_W-1:0],
                                                    row_next.win_bucket[WIN_BUCKET_W-1:0], side)];
        end
        if (k > 0 && entry_key[k] <= entry_key[k-1]) begin
          sorted = 1'b0;
        end
      end
    end
  end

  // Tail the slot starts from
  always_comb begin
    row_tail = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == row.cache.used) begin
        row_tail = row.cache.entry[k].offset;
      end
    end
  end

  // Window levels of the side, those up to the cache tail, and those past it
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

  // The same for the cache after the S12 fill
  always_comb begin
    fill_sorted        = 1'b1;
    fill_marked        = 1'b1;
    fill_window_cached = '0;
    fill_window_ahead  = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < fill_row.cache.used) begin
        if (in_window(fill_row.cache.entry[k].offset, fill_row.win_bucket)) begin
          fill_window_cached = fill_window_cached + 1'b1;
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

  // Compare the window part of the filled cache with the room that the far levels above the
  // window leave it, and check that the cached ones lead
  always_comb begin
    logic [TOTAL_W-1:0] capacity;
    fill_window_levels = TOTAL_W'(unsigned'($countones(fill_rank_bits)));
    fill_reserved = reserved_of(fill_row.far_above, fill_row.cached_above);
    capacity = TOTAL_W'(TOPN_CACHE)
             - ((fill_row.far_above > TOTAL_W'(TOPN_CACHE)) ? TOTAL_W'(TOPN_CACHE)
                                                           : fill_row.far_above);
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

  // The same for a release fill, ranked in the new window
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
    release_cached = '0;
    release_ahead  = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < release_row.cache.used && in_window(
              release_row.cache.entry[k].offset, release_row.win_bucket
          )) begin
        release_cached = release_cached + 1'b1;
      end
    end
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

  // The cache holds the best levels of the side in price order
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

  // A window level is marked in the bitmap exactly while it holds an order
  a_bit_follows_level :
  assert property (@(posedge clk) disable iff (!rst_n) op && !in_far |-> rank_bits[rank_of_ring(
      offset[RING_W-1:0], row_next.win_bucket[WIN_BUCKET_W-1:0], side
  )] == (level_count != '0));

  // The tail kept for the refill search is the last cached level
  a_tail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used != '0
    |-> tail_next == row_next.cache.entry[row_next.cache.used-1'b1].offset);

  // The window moves only when the first level of an empty side places it, and a far level
  // lies outside it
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

  // The tail place prepared ahead of the loop matches the row it starts from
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

  // Views are held only where far pulls exist
  a_owed_far :
  assert property (@(posedge clk) disable iff (!rst_n) publish_op |-> FAR_LEVELS || !publish_owed);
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

  // Levels of each side after the S12 slot, and whether its view would show fewer than exist
  always_comb begin
    for (int unsigned other = 0; other < 2; other++) begin
      side_total[other] = (publish_op && publish_side == 1'(other)) ? publish_total
                                                                   : kept_total[other];
      side_needed[other] = (side_total[other] > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS)
                                                                       : side_total[other];
      side_short[other] = TOTAL_W'(shown_used[other]) < side_needed[other];
    end
  end

  // A published view shows five levels whenever five exist, and a view left short asks for a
  // pull, whose slot brings in the missing levels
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

  // The fill appends the next levels of the side in order behind the cached far levels above
  // the window and the places reserved for the others, and keeps the tail known
  a_fill_best :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op |-> fill_sorted && fill_marked && fill_window_ahead == fill_window_cached && fill_head
             && TOTAL_W'(fill_row.cache.used) + TOTAL_W'(fill_reserved) <= fill_row.total);

  // Every level operation and merge leaves no more window levels than the far levels above the
  // window leave room for, and all of them unless the cache with its reserved places still holds
  // a full view. The refill prediction can miss a level, so the three places past the view are
  // not always filled.
  a_window_part :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op |-> fill_window_cached <= fill_window_due
             && (fill_window_cached == fill_window_due
                 || TOTAL_W'(fill_row.cache.used) + TOTAL_W'(fill_reserved)
                    >= TOTAL_W'(TOPN_LEVELS)));

  // A release fill leaves the best window levels of the new window, up to eight
  a_release_part :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_s12 |-> release_ahead == release_cached
                 && release_cached == ((release_levels < TOTAL_W'(TOPN_CACHE)) ?
                                       release_levels : TOTAL_W'(TOPN_CACHE)));

  a_fill_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_op && fill_row.cache.used != '0
    |-> fill_tail_pos == pos_of(
      fill_row.cache.entry[fill_row.cache.used-1'b1].offset, fill_row.win_bucket, fill_side
  ));

  // A release fill lists the levels that follow the cache tail, or the last cached far level
  // above the window while places are reserved, or the better end of the range
  a_release_from :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_s11 |-> release_from == pull_point_of(
      row, release_side
  ));

  // Window levels come first among the levels missing from a cache unless its tail lies below
  // the window, or places are reserved for uncached far levels above the window
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_missing_first(input gob_topn_row_t check_row,
                                                input logic check_side);
    logic          [TOTAL_W-1:0] cached_window;
    gob_tail_pos_t               check_tail;
    cached_window = '0;
    check_tail    = '{above: 1'b0, below: 1'b0, rank: '0};
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < check_row.cache.used) begin
        check_tail = pos_of(check_row.cache.entry[k].offset, check_row.win_bucket, check_side);
        if (in_window(check_row.cache.entry[k].offset, check_row.win_bucket)) begin
          cached_window = cached_window + 1'b1;
        end
      end
    end
    return cached_window < check_row.total - check_row.far_levels && !check_tail.below
        && reserved_of(
        check_row.far_above, check_row.cached_above
    ) == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A view that starts to wait does so for a far level, never for a window level, and without
  // far levels no view waits at all. A view owed from an earlier wait waits with it.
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

  // Requests and updates carry known values
  a_refill_known :
  assert property (@(posedge clk) disable iff (!rst_n) refill_req |-> !$isunknown(refill_rrow));
  a_view_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      view_valid
  ) && (view_valid == (view_mask != 2'b00)));
  a_wait_with_pull :
  assert property (@(posedge clk) disable iff (!rst_n) pull_wait |-> pull_req);

  // Every held view is named by a pull request of its own side in the same cycle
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

  // The refill arrived too late to refill the cache completely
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
