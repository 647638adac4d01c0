// Bitmap searches for the top-N cache

interface gob_bm_if;
  import gob_pkg::*;
  import gob_side_pkg::*;

  // S7: newest written row for the slot, one-hot by its age at S8, none takes the RAM row
  logic [      S8_FWD-1:0] s7_fwd_sel;
  logic [WIN_BUCKET_W-1:0] s7_rotation;

  // S8: ring rows of the first levels past the cache tail, searched in the RAM or older row
  // (0) and in the row written in the last cycle (1), so the select comes last
  logic [WIN_BUCKET_W-1:0] s8_rotation   [2];
  logic [             1:0] s8_from_valid;
  logic [      RING_W-1:0] s8_from_rank  [2];
  logic [     S8_NEXT-1:0] s8_found      [2];
  logic [  LVL_RROW_W-1:0] s8_rrow       [2] [S8_NEXT];
  logic [  LVL_RROW_W-1:0] s8_rank_row   [2] [S8_NEXT];

  // S10: newest written row by its age at S11, and the S11 level operation
  logic [   FWD_DEPTH-1:0] s10_fwd_sel;
  logic [WIN_BUCKET_W-1:0] s11_rotation;
  logic                    s11_op;
  logic                    s11_set;
  logic                    s11_clear;

  // S11: occupancy after the operation, in search rank order
  logic [   WIN_TICKS-1:0] s11_rank_bits;

  modport topn(
      output s7_fwd_sel,
      output s7_rotation,
      output s8_rotation,
      output s8_from_valid,
      output s8_from_rank,
      input s8_found,
      input s8_rrow,
      input s8_rank_row,
      output s10_fwd_sel,
      output s11_rotation,
      output s11_op,
      output s11_set,
      output s11_clear,
      input s11_rank_bits
  );

  modport bitmap(
      input s7_fwd_sel,
      input s7_rotation,
      input s8_rotation,
      input s8_from_valid,
      input s8_from_rank,
      output s8_found,
      output s8_rrow,
      output s8_rank_row,
      input s10_fwd_sel,
      input s11_rotation,
      input s11_op,
      input s11_set,
      input s11_clear,
      output s11_rank_bits
  );
endinterface
