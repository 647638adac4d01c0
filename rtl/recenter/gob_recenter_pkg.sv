// Recentering types and window arithmetic

package gob_recenter_pkg;
  import gob_pkg::*;

  // Window geometry
  localparam int unsigned BUCKET_W = WIN_POS_W;
  localparam int unsigned BUCKET_SHIFT = $clog2(BUCKET_TICKS);
  localparam int unsigned FAR_SHIFT = $clog2(FAR_BUCKET_TICKS);
  localparam int unsigned WIN_PLACES = RANGE_TICKS / BUCKET_TICKS;
  localparam int unsigned LAST_BUCKET = WIN_PLACES - WIN_BUCKETS;
  localparam int unsigned POS_W = OFFSET_W + 2;

  // Cycle stamps of triggers
  localparam int unsigned STAMP_W = 24;

  // Row jobs of one engine and far operations in flight per port
  localparam int unsigned JOBS = 4;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned TAGS = 8;
  localparam int unsigned TAG_W = $clog2(TAGS);

  // Pull requests held at once
  localparam int unsigned PULL_QUEUE = 4;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic signed [POS_W-1:0] pos_t;

  // Trigger queue entry
  typedef struct packed {
    logic [BOOK_W-1:0]  book;
    logic               side;
    logic [STAMP_W-1:0] stamp;
  } trig_entry_t;

  // Header of the latest event of a book side
  typedef struct packed {
    logic [LOCATE_W-1:0] locate;
    logic [SEQ_W-1:0]    seq;
    logic [TS_W-1:0]     timestamp;
  } pull_header_t;

  // Held pull request waiting for room in the pull queue
  typedef struct packed {
    logic [BOOK_W-1:0]         book;
    logic                      side;
    logic [OFFSET_W-1:0] from;
    pull_header_t              header;
  } pull_held_t;

  // Pull request queue entry
  typedef struct packed {
    logic [BOOK_W-1:0]         book;
    logic                      side;
    logic [OFFSET_W-1:0] from;
    logic                      held;
    logic                      cleared;
    logic                      tag_valid;
    logic [PARK_Q_W-1:0]       tag;
    logic [LOCATE_W-1:0]       locate;
    logic [SEQ_W-1:0]          seq;
    logic [TS_W-1:0]           timestamp;
  } pull_entry_t;

  // Far request of one engine
  typedef struct packed {
    gob_far_op_e         op;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          level;
    logic                toward_high;
  } far_req_t;

  // Window bucket of an offset
  function automatic logic [OFFSET_W-1:0] bucket_of(input logic [OFFSET_W-1:0] offset);
    return offset >> BUCKET_SHIFT;
  endfunction

  // Clamp a signed window start to the places inside the range
  function automatic bucket_t clamp_bucket(input pos_t start);
    if (start < 0) begin
      return '0;
    end
    if (start > pos_t'(LAST_BUCKET)) begin
      return bucket_t'(LAST_BUCKET);
    end
    return bucket_t'(start);
  endfunction

  // Window start for a best price: stay while it sits in the inner two buckets, slide one
  // bucket from an outer one, and place it as a first ADD would when it lies outside
  function automatic bucket_t target_of(input logic side, input bucket_t win_bucket,
                                        input logic best_valid, input logic [OFFSET_W-1:0] best);
    pos_t best_bucket;
    pos_t position;
    best_bucket = pos_t'(bucket_of(best));
    position    = best_bucket - pos_t'(win_bucket);
    if (!best_valid || position == 1 || position == 2) begin
      return win_bucket;
    end
    if (position == 0) begin
      return clamp_bucket(pos_t'(win_bucket) - 1);
    end
    if (position == 3) begin
      return clamp_bucket(pos_t'(win_bucket) + 1);
    end
    return clamp_bucket(best_bucket - ((side == SIDE_ASK) ? pos_t'(1) : pos_t'(2)));
  endfunction

  // Best price beyond either end of the window
  function automatic logic outside_window(input bucket_t win_bucket,
                                          input logic [OFFSET_W-1:0] best);
    pos_t position;
    position = pos_t'(bucket_of(best)) - pos_t'(win_bucket);
    return position < 0 || position > pos_t'(WIN_BUCKETS - 1);
  endfunction

  // Window bucket that a ring bucket holds for a window start
  function automatic bucket_t held_bucket(input bucket_t win_bucket, input logic [1:0] ring_bucket);
    logic [1:0] step;
    step = ring_bucket - win_bucket[1:0];
    return win_bucket + bucket_t'(step);
  endfunction

  // Rank of an offset on its side, growing toward the worse prices
  function automatic logic [OFFSET_W-1:0] rank_of(input logic side,
                                                  input logic [OFFSET_W-1:0] offset);
    return (side == SIDE_ASK) ? offset : ~offset;
  endfunction

endpackage
