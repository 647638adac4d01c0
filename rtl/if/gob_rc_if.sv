// Side stage and recentering: triggers, side state, window writes and far pulls

interface gob_rc_if;
  import gob_pkg::*;

  // S12: the best price left the inner buckets, or the side needs a jump
  logic                          trig;
  logic        [     BOOK_W-1:0] trig_book;
  logic                          trig_side;
  logic                          trig_jump;

  // S6 of an engine slot with side_re: state of both sides of its book
  logic                          st_valid;
  logic        [  WIN_POS_W-1:0] st_win_bucket    [2];
  logic        [   BM_ROW_W-1:0] st_bitmap        [2];
  logic        [            1:0] st_best_valid;
  logic        [   OFFSET_W-1:0] st_best          [2];
  logic        [            1:0] st_tail_valid;
  logic        [   OFFSET_W-1:0] st_tail          [2];

  // S12 of an engine slot with side_we: new window and bitmap of its side
  logic        [  WIN_POS_W-1:0] wr_win_bucket;
  logic        [   BM_ROW_W-1:0] wr_bitmap;

  // S12: the cache of a side needs far levels past its tail
  logic                          pull_req;
  logic        [     BOOK_W-1:0] pull_book;
  logic                          pull_side;
  logic        [   OFFSET_W-1:0] pull_from;

  // S12: the view of a side waits for its pull
  logic                          pull_wait;

  // S12: the slot holds the other side of pull_book too, which waits for a pull of its own
  logic                          pull_second_req;
  logic        [   OFFSET_W-1:0] pull_second_from;

  // S12: sides of pull_book that the slot publishes without holding them
  logic        [            1:0] pull_published;

  // S11 of an engine slot with pull_merge: far levels past the tail, best first, the offset
  // they follow (the pull's pull_from), and the header of the side's latest event for a view
  // that waited
  gob_pulled_t [PULL_LEVELS-1:0] merge_level;
  logic        [   OFFSET_W-1:0] merge_from;

  // S11 of an engine slot with side_we: merge_level holds the levels of the new window past
  // the cache tail (merge_from), best first, and fewer than PULL_LEVELS only when no further
  // window level exists. The side appends as many as its cache has room for.
  logic                          merge_fill;
  logic                          merge_held;
  logic        [   LOCATE_W-1:0] merge_locate;
  logic        [      SEQ_W-1:0] merge_seq;
  logic        [       TS_W-1:0] merge_timestamp;

  modport side(
      output trig,
      output trig_book,
      output trig_side,
      output trig_jump,
      output st_valid,
      output st_win_bucket,
      output st_bitmap,
      output st_best_valid,
      output st_best,
      output st_tail_valid,
      output st_tail,
      input wr_win_bucket,
      input wr_bitmap,
      output pull_req,
      output pull_book,
      output pull_side,
      output pull_from,
      output pull_wait,
      output pull_second_req,
      output pull_second_from,
      output pull_published,
      input merge_level,
      input merge_from,
      input merge_fill,
      input merge_held,
      input merge_locate,
      input merge_seq,
      input merge_timestamp
  );

  modport recenter(
      input trig,
      input trig_book,
      input trig_side,
      input trig_jump,
      input st_valid,
      input st_win_bucket,
      input st_bitmap,
      input st_best_valid,
      input st_best,
      input st_tail_valid,
      input st_tail,
      output wr_win_bucket,
      output wr_bitmap,
      input pull_req,
      input pull_book,
      input pull_side,
      input pull_from,
      input pull_wait,
      input pull_second_req,
      input pull_second_from,
      input pull_published,
      output merge_level,
      output merge_from,
      output merge_fill,
      output merge_held,
      output merge_locate,
      output merge_seq,
      output merge_timestamp
  );
endinterface
