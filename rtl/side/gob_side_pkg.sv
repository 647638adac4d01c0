// Side stage types and window order

package gob_side_pkg;
  import gob_pkg::*;

  // Cache geometry
  localparam int unsigned USED_W = $clog2(TOPN_CACHE + 1);
  localparam int unsigned TOTAL_W = OFFSET_W + 1;
  localparam int unsigned BUCKET_W = WIN_POS_W;
  localparam int unsigned WIN_BUCKET_W = $clog2(WIN_BUCKETS);
  localparam int unsigned BUCKET_SHIFT = BUCKET_BITS;
  localparam int unsigned RANGE_BUCKETS = RANGE_TICKS / BUCKET_TICKS;

  // Rows written by the S11 slots still ahead of the RAM, which is read at S4
  localparam int unsigned FWD_DEPTH = 8;
  localparam int unsigned S6_FWD = 4;

  // Older slots of a side that the refill request at S7 looks through, and the levels past the
  // tail that it can then need
  localparam int unsigned OLDER = 4;
  localparam int unsigned S7_NEXT = OLDER + 1;
  localparam int unsigned NEXT_COUNT_W = $clog2(S7_NEXT + 1);

  // Far levels above the window that the prediction follows. Past this count the older slots
  // cannot bring it down to the cache size.
  localparam int unsigned ABOVE_LIMIT = TOPN_CACHE + OLDER;
  localparam int unsigned ABOVE_W = $clog2(ABOVE_LIMIT + OLDER + 1);

  // Refill rows of the older slots kept beside the slot's own. The S12 search sees the rows of
  // the five slots ahead, which were in flight between S8 and S12 at the slot's own S7.
  localparam int unsigned HELD_ROWS = OLDER + 1;

  // Place of a cache tail against the window: a far tail above it (every window level follows),
  // a far tail below it (none follows), or the window rank of a tail inside it
  typedef struct packed {
    logic              above;
    logic              below;
    logic [RING_W-1:0] rank;
  } gob_tail_pos_t;

  // One cached level
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [QTY_W-1:0]    qty;
    logic [CNT_W-1:0]    count;
  } gob_cache_entry_t;

  // Cached levels in price order
  typedef struct packed {
    logic [USED_W-1:0]                 used;
    gob_cache_entry_t [TOPN_CACHE-1:0] entry;
  } gob_cache_t;

  // Top-N and window state of one book side: the book base of its last event, every level of the
  // side, those in the far store, those of them on the better side of the window and how many of
  // those lead the cache, and the best of them wherever they live
  typedef struct packed {
    logic [PRICE_W-1:0]  base;
    logic [BUCKET_W-1:0] win_bucket;
    logic [TOTAL_W-1:0]  total;
    logic [TOTAL_W-1:0]  far_levels;
    logic [TOTAL_W-1:0]  far_above;
    logic [USED_W-1:0]   cached_above;
    gob_cache_t          cache;
  } gob_topn_row_t;

  localparam int unsigned TOPN_ROW_W = $bits(gob_topn_row_t);

  // Levels a view can show, the rest cleared
  typedef struct packed {
    logic [USED_W-1:0]               used;
    gob_cache_entry_t [TOPN_PUB-1:0] entry;
  } gob_shown_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Offset of the last of the first count cached levels, or the given offset for a count of 0
  function automatic logic [OFFSET_W-1:0] offset_at(
      input gob_cache_t cache, input logic [USED_W-1:0] count, input logic [OFFSET_W-1:0] empty);
    logic [OFFSET_W-1:0] point;
    point = empty;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == count) begin
        point = cache.entry[k].offset;
      end
    end
    return point;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Move the cached levels from a place on back by count places, leaving the places between
  function automatic gob_cache_t opened_at(input gob_cache_t cache, input logic [USED_W-1:0] at,
                                           input logic [USED_W-1:0] count);
    gob_cache_t opened;
    opened = cache;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) >= at + count) begin
        for (int unsigned shift = 1; shift <= TOPN_CACHE; shift++) begin
          if (USED_W'(shift) == count && k >= shift) begin
            opened.entry[k] = cache.entry[k-shift];
          end
        end
      end
    end
    return opened;
  endfunction

  // Places of the cache kept for uncached far levels above the window. They sit between the
  // cached far levels above the window and the window levels, and hold no data.
  function automatic logic [USED_W-1:0] reserved_of(input logic [TOTAL_W-1:0] far_above,
                                                    input logic [USED_W-1:0] cached_above);
    logic [USED_W-1:0] places;
    places = (far_above > TOTAL_W'(TOPN_CACHE)) ? USED_W'(TOPN_CACHE) : USED_W'(far_above);
    return places - cached_above;
  endfunction

  // Note a full cache, whose reserved places count with its entries in a build with far levels
  function automatic logic full_of(input logic far, input logic [USED_W-1:0] used,
                                   input logic [TOTAL_W-1:0] far_above,
                                   input logic [USED_W-1:0] cached_above);
    return far ? (USED_W + 1)'(used) + (USED_W + 1)'(reserved_of(far_above, cached_above)) >=
        (USED_W + 1)'(TOPN_CACHE) : used == USED_W'(TOPN_CACHE);
  endfunction

  // Keep a count of far levels above the window up to the limit that the prediction follows
  function automatic logic [ABOVE_W-1:0] above_kept(input logic [TOTAL_W-1:0] far_above);
    return (far_above > TOTAL_W'(ABOVE_LIMIT)) ? ABOVE_W'(ABOVE_LIMIT) : ABOVE_W'(far_above);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Count the cache entries that a view may show, none past a reserved place
  function automatic logic [USED_W-1:0] showable_of(input gob_topn_row_t row);
    return (reserved_of(row.far_above, row.cached_above) != '0) ? row.cached_above : row.cache.used;
  endfunction

  // Start a pull from the last cached far level above the window while places are reserved, from
  // the cache tail otherwise, and from the better end of the range when there is neither
  function automatic logic [OFFSET_W-1:0] pull_point_of(input gob_topn_row_t row, input logic side);
    return offset_at(row.cache, showable_of(row), {OFFSET_W{side != SIDE_ASK}});
  endfunction

  // The first cached level is the best of the side only when no far level above the window
  // comes before it
  function automatic logic best_known_of(input gob_topn_row_t row);
    return row.cache.used != '0 && (row.cached_above != '0 || row.far_above == '0);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Levels of a cache that a view of the given depth shows
  function automatic gob_shown_t shown_of(input gob_cache_t cache, input logic [USED_W-1:0] levels);
    gob_shown_t shown;
    shown      = '0;
    shown.used = (cache.used > levels) ? levels : cache.used;
    for (int unsigned k = 0; k < TOPN_PUB; k++) begin
      if (USED_W'(k) < shown.used) begin
        shown.entry[k] = cache.entry[k];
      end
    end
    return shown;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Levels of a row that a view of the given depth shows
  function automatic gob_shown_t shown_of_row(input gob_topn_row_t row,
                                              input logic [USED_W-1:0] levels);
    logic [USED_W-1:0] showable;
    showable = showable_of(row);
    return shown_of(row.cache, (showable < levels) ? showable : levels);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Offset of the last cached level, or the given offset for an empty cache
  function automatic logic [OFFSET_W-1:0] tail_of(input gob_cache_t cache,
                                                  input logic [OFFSET_W-1:0] empty);
    return offset_at(cache, cache.used, empty);
  endfunction

  // Cache entries in use, as a mask from entry 0
  function automatic logic [TOPN_CACHE-1:0] live_of(input logic [USED_W-1:0] used);
    logic [TOPN_CACHE-1:0] live;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      live[k] = USED_W'(k) < used;
    end
    return live;
  endfunction

  // Ring position of the window's first tick
  function automatic logic [RING_W-1:0] win_start(input logic [WIN_BUCKET_W-1:0] rotation);
    return RING_W'(rotation) << (RING_W - WIN_BUCKET_W);
  endfunction

  // Ring row of the window's first tick
  function automatic logic [LVL_RROW_W-1:0] win_start_row(input logic [WIN_BUCKET_W-1:0] rotation);
    return LVL_RROW_W'(win_start(rotation) >> LVL_SLOT_W);
  endfunction

  // Search rank of a ring position: 0 is the best price of the side
  function automatic logic [RING_W-1:0] rank_of_ring(
      input logic [RING_W-1:0] ring, input logic [WIN_BUCKET_W-1:0] rotation, input logic side);
    logic [RING_W-1:0] position;
    position = ring - win_start(rotation);
    return (side == SIDE_ASK) ? position : ~position;
  endfunction

  // Price offset of a ring position inside the window
  function automatic logic [OFFSET_W-1:0] offset_of_ring(input logic [RING_W-1:0] ring,
                                                         input logic [BUCKET_W-1:0] win_bucket);
    logic [OFFSET_W-1:0] window_base;
    logic [  RING_W-1:0] position;
    window_base = OFFSET_W'(win_bucket) << $clog2(BUCKET_TICKS);
    position    = ring - win_start(win_bucket[WIN_BUCKET_W-1:0]);
    return window_base + OFFSET_W'(position);
  endfunction

  // Ring row holding a rank row
  function automatic logic [LVL_RROW_W-1:0] ring_row_of_rank_row(
      input logic [LVL_RROW_W-1:0] rank_row, input logic [WIN_BUCKET_W-1:0] rotation,
      input logic side);
    logic [LVL_RROW_W-1:0] position_row;
    position_row = (side == SIDE_ASK) ? rank_row : ~rank_row;
    return position_row + win_start_row(rotation);
  endfunction

  // Rank row of a ring row
  function automatic logic [LVL_RROW_W-1:0] rank_row_of_ring_row(
      input logic [LVL_RROW_W-1:0] ring_row, input logic [WIN_BUCKET_W-1:0] rotation,
      input logic side);
    logic [LVL_RROW_W-1:0] position_row;
    position_row = ring_row - win_start_row(rotation);
    return (side == SIDE_ASK) ? position_row : ~position_row;
  endfunction

  // Book and side of a slot; an engine slot names them in its command. The helpers below take
  // whole slots and offsets and read only the fields they need.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BOOK_W-1:0] slot_book(input gob_slot_t slot);
    return (slot.kind == SLOT_ENGINE) ? slot.eng.book : slot.book;
  endfunction

  function automatic logic slot_side(input gob_slot_t slot);
    return (slot.kind == SLOT_ENGINE) ? slot.eng.side : slot.side;
  endfunction

  // Engine slot that passes its side's row through the S11 loop and writes it at S12
  function automatic logic row_engine(input gob_slot_t slot);
    return slot.valid && slot.kind == SLOT_ENGINE
        && (slot.eng.side_we || slot.eng.side_zero || slot.eng.pull_merge);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Price order key of a level: lower is better on both sides
  function automatic logic [OFFSET_W-1:0] key_of(input logic [OFFSET_W-1:0] offset,
                                                 input logic side);
    return (side == SIDE_ASK) ? offset : ~offset;
  endfunction

  // Window bucket that holds an offset, counted from the window's first bucket
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BUCKET_W:0] bucket_in_window(input logic [OFFSET_W-1:0] offset,
                                                         input logic [BUCKET_W-1:0] win_bucket);
    return {1'b0, offset[OFFSET_W-1:BUCKET_SHIFT]} - {1'b0, win_bucket};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_window(input logic [OFFSET_W-1:0] offset,
                                     input logic [BUCKET_W-1:0] win_bucket);
    return bucket_in_window(offset, win_bucket) < (BUCKET_W + 1)'(WIN_BUCKETS);
  endfunction

  // A far level on the better side of the window: above the bid window or below the ask window
  function automatic logic better_than_window(
      input logic [OFFSET_W-1:0] offset, input logic [BUCKET_W-1:0] win_bucket, input logic side);
    logic [BUCKET_W:0] bucket;
    bucket = bucket_in_window(offset, win_bucket);
    if (side == SIDE_ASK) begin
      return bucket[BUCKET_W];
    end
    return !bucket[BUCKET_W] && bucket >= (BUCKET_W + 1)'(WIN_BUCKETS);
  endfunction

  // Place of a level against the window
  function automatic gob_tail_pos_t pos_of(input logic [OFFSET_W-1:0] offset,
                                           input logic [BUCKET_W-1:0] win_bucket, input logic side);
    gob_tail_pos_t pos;
    pos.rank  = rank_of_ring(offset[RING_W-1:0], win_bucket[WIN_BUCKET_W-1:0], side);
    pos.above = !in_window(offset, win_bucket) && better_than_window(offset, win_bucket, side);
    pos.below = !in_window(offset, win_bucket) && !better_than_window(offset, win_bucket, side);
    return pos;
  endfunction

  // A window rank that follows a tail
  function automatic logic past_tail(input logic [RING_W-1:0] rank, input gob_tail_pos_t pos);
    return pos.above || (!pos.below && rank > pos.rank);
  endfunction

  // Cached levels of a side that live in the far store
  function automatic logic [TOTAL_W-1:0] far_count(input logic [BUCKET_W-1:0] win_bucket,
                                                   input gob_cache_t cache);
    logic [TOTAL_W-1:0] count;
    count = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) < cache.used && !in_window(cache.entry[k].offset, win_bucket)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Window of a side placed by its first level: the best bid in bucket 2 and the best ask in
  // bucket 1, kept inside the range
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BUCKET_W-1:0] placed_window(input logic [OFFSET_W-1:0] offset,
                                                        input logic side);
    logic [BUCKET_W-1:0] bucket;
    logic [BUCKET_W-1:0] below;
    bucket = offset[OFFSET_W-1:BUCKET_SHIFT];
    below  = (side == SIDE_ASK) ? BUCKET_W'(1'b1) : BUCKET_W'(2'd2);
    if (bucket < below) begin
      return '0;
    end
    if (bucket - below > BUCKET_W'(RANGE_BUCKETS - WIN_BUCKETS)) begin
      return BUCKET_W'(RANGE_BUCKETS - WIN_BUCKETS);
    end
    return bucket - below;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Recentering need of a side: a jump, or a slide up or down one bucket. The best level lies
  // beyond the better end of the window exactly when far levels lie above the window, which the
  // count says whether or not the cache holds them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] recenter_need(
      input logic [BUCKET_W-1:0] need_win, input logic [TOTAL_W-1:0] need_far,
      input logic [TOTAL_W-1:0] need_above, input logic [WIN_BUCKETS-1:0] ring_buckets,
      input logic need_side);
    logic [WIN_BUCKETS-1:0] position;
    logic [WIN_BUCKET_W-1:0] best;
    logic jump;
    for (int unsigned p = 0; p < WIN_BUCKETS; p++) begin
      position[p] = ring_buckets[WIN_BUCKET_W'(p)+need_win[WIN_BUCKET_W-1:0]];
    end
    best = '0;
    for (int unsigned p = 0; p < WIN_BUCKETS; p++) begin
      if (position[WIN_BUCKETS-1-p] && need_side == SIDE_ASK) begin
        best = WIN_BUCKET_W'(WIN_BUCKETS - 1 - p);
      end
      if (position[p] && need_side == SIDE_BID) begin
        best = WIN_BUCKET_W'(p);
      end
    end
    jump = (position == '0 && need_far != '0) || need_above != '0;
    return {
      jump,
      !jump && position != '0 && best == WIN_BUCKET_W'(WIN_BUCKETS - 1)
          && need_win != BUCKET_W'(RANGE_BUCKETS - WIN_BUCKETS),
      !jump && position != '0 && best == '0 && need_win != '0
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
