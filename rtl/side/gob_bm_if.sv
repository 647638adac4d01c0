// Bitmap searches for the top-N cache

interface gob_bm_if;
  import gob_pkg::*;
  import gob_side_pkg::*;

  // S6: newest written row for the slot by its age at S6 (none takes the RAM row), the
  // window and the cache tail to search from
  logic [      S6_FWD-1:0] s6_fwd_sel;
  logic [WIN_BUCKET_W-1:0] s6_rotation;
  logic                    s6_from_valid;
  logic [      RING_W-1:0] s6_from_rank;

  // S7: rows of the first levels past the cache tail, searched at S6 in the RAM or older row
  // (0) and at S7 in the row written in the last cycle (1), so the select comes last
  logic                    s7_from_valid;
  logic [      RING_W-1:0] s7_from_rank;
  logic [     S7_NEXT-1:0] s7_found          [2];
  logic [  LVL_RROW_W-1:0] s7_rrow           [2] [         S7_NEXT];
  logic [NEXT_COUNT_W-1:0] s7_running        [2] [LVL_ROWS_PER_WIN];

  // S7: the slot's own tick in each of those rows
  logic                    s7_own_set        [2];

  // S10: newest written row by its age at S11, the window it is ranked in and the refill row
  // read for the S11 slot, and the S11 level operation
  logic [   FWD_DEPTH-1:0] s10_fwd_sel;
  logic [WIN_BUCKET_W-1:0] s10_rotation;
  logic [  LVL_RROW_W-1:0] s10_rrow;
  logic [WIN_BUCKET_W-1:0] s11_rotation;
  logic                    s11_op;
  logic                    s11_zero;
  logic                    s11_set;
  logic                    s11_clear;

  // S11: occupancy before and after the operation, in search rank order, and the refill row's
  // lanes before the operation
  logic [   WIN_TICKS-1:0] s11_pre_rank_bits;
  logic [   WIN_TICKS-1:0] s11_rank_bits;
  logic [ LVL_PER_ROW-1:0] s11_refill_bits;

  // S6: both sides' rows for an engine read
  logic [   WIN_TICKS-1:0] s6_bits           [2];

  // S12: engine writes of the S12 side, its buckets before and after the slot in ring order, and
  // its occupancy after the slot in rank order
  logic                    s12_we;
  logic                    s12_zero;
  logic [   WIN_TICKS-1:0] s12_bits;
  logic [ WIN_BUCKETS-1:0] s12_pre_buckets;
  logic [ WIN_BUCKETS-1:0] s12_post_buckets;
  logic [   WIN_TICKS-1:0] s12_rank_bits;

  modport topn(
      output s6_fwd_sel,
      output s6_rotation,
      output s6_from_valid,
      output s6_from_rank,
      output s7_from_valid,
      output s7_from_rank,
      input s7_found,
      input s7_rrow,
      input s7_running,
      input s7_own_set,
      output s10_fwd_sel,
      output s10_rotation,
      output s10_rrow,
      output s11_rotation,
      output s11_op,
      output s11_zero,
      output s11_set,
      output s11_clear,
      input s11_pre_rank_bits,
      input s11_rank_bits,
      input s11_refill_bits,
      input s6_bits,
      output s12_we,
      output s12_zero,
      output s12_bits,
      input s12_pre_buckets,
      input s12_post_buckets,
      input s12_rank_bits
  );

  modport bitmap(
      input s6_fwd_sel,
      input s6_rotation,
      input s6_from_valid,
      input s6_from_rank,
      input s7_from_valid,
      input s7_from_rank,
      output s7_found,
      output s7_rrow,
      output s7_running,
      output s7_own_set,
      input s10_fwd_sel,
      input s10_rotation,
      input s10_rrow,
      input s11_rotation,
      input s11_op,
      input s11_zero,
      input s11_set,
      input s11_clear,
      output s11_pre_rank_bits,
      output s11_rank_bits,
      output s11_refill_bits,
      output s6_bits,
      input s12_we,
      input s12_zero,
      input s12_bits,
      output s12_pre_buckets,
      output s12_post_buckets,
      output s12_rank_bits
  );
endinterface
