// Far store operations of one engine on the engine copy

interface gob_fareng_if;
  import gob_pkg::*;

  // Request, held until granted
  logic                        req;
  gob_far_op_e                 op;
  logic        [   BOOK_W-1:0] book;
  logic                        side;
  logic        [  EPOCH_W-1:0] epoch;
  logic        [ OFFSET_W-1:0] offset;
  gob_level_t                  level;
  logic                        toward_high;
  logic                        gnt;

  // Responses in request order
  logic                        rsp_valid;
  logic                        rsp_hit;
  gob_level_t                  rsp_level;
  logic                        rsp_full;
  logic                        rsp_found;
  logic        [          7:0] rsp_bucket;
  logic        [FAR_CNT_W-1:0] rsp_count;

  modport far(
      input req,
      input op,
      input book,
      input side,
      input epoch,
      input offset,
      input level,
      input toward_high,
      output gnt,
      output rsp_valid,
      output rsp_hit,
      output rsp_level,
      output rsp_full,
      output rsp_found,
      output rsp_bucket,
      output rsp_count
  );

  modport engine(
      output req,
      output op,
      output book,
      output side,
      output epoch,
      output offset,
      output level,
      output toward_high,
      input gnt,
      input rsp_valid,
      input rsp_hit,
      input rsp_level,
      input rsp_full,
      input rsp_found,
      input rsp_bucket,
      input rsp_count
  );
endinterface
