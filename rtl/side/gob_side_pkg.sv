// Side stage types and window order

package gob_side_pkg;
  import gob_pkg::*;

  // Cache geometry
  localparam int unsigned USED_W = $clog2(TOPN_CACHE + 1);
  localparam int unsigned TOTAL_W = OFFSET_W + 1;
  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned WIN_BUCKET_W = $clog2(WIN_BUCKETS);

  // Rows written by the S11 slots still ahead of the RAM, which is read at S4
  localparam int unsigned FWD_DEPTH = 8;
  localparam int unsigned S6_FWD = 4;

  // Older slots of a side that the refill request at S7 looks through, and the levels past the
  // tail that it can then need
  localparam int unsigned OLDER = 4;
  localparam int unsigned OLDER_W = $clog2(OLDER);
  localparam int unsigned S7_NEXT = OLDER + 1;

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

  // Top-N and window state of one book side
  typedef struct packed {
    logic [BUCKET_W-1:0] win_bucket;
    logic [TOTAL_W-1:0]  total;
    gob_cache_t          cache;
  } gob_topn_row_t;

  localparam int unsigned TOPN_ROW_W = $bits(gob_topn_row_t);

  // Levels a view can show, the rest cleared
  typedef struct packed {
    logic [USED_W-1:0]               used;
    gob_cache_entry_t [TOPN_PUB-1:0] entry;
  } gob_shown_t;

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

endpackage
