// Target window of a recentering engine

module gob_rc_plan
  import gob_pkg::*;
  import gob_recenter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic side,

    // Engine steps
    input logic start,
    input logic reading,
    input logic seeking,
    input logic choosing,
    input logic probing,

    // Side state from the engine's side_re slot at S6
    input logic                   st_take,
    input bucket_t                st_win_bucket[2],
    input logic    [BM_ROW_W-1:0] st_bitmap    [2],
    input logic    [         1:0] st_best_valid,
    input logic    [OFFSET_W-1:0] st_best      [2],
    input logic    [         1:0] st_tail_valid,
    input logic    [OFFSET_W-1:0] st_tail      [2],

    // Far requests of the plan and their answers
    output logic                       take_best,
    output logic                       take_seek,
    output logic                       take_probe,
    output logic        [         1:0] probe_ring,
    output gob_far_op_e                req_op,
    output logic        [OFFSET_W-1:0] req_offset,
    output logic                       req_toward_high,
    input  logic                       req_load,
    input  logic                       rsp_best,
    input  logic                       rsp_seek,
    input  logic                       rsp_probe,
    input  logic        [         1:0] rsp_ring,
    input  logic                       rsp_found,
    input  logic                       rsp_hit,
    input  logic        [         7:0] rsp_bucket,

    // Plan
    output logic                      st_seen,
    output logic                      best_seen,
    output logic                      far_seek,
    output logic                      seek_done,
    output logic                      probe_done,
    output bucket_t                   old_bucket,
    output bucket_t                   target,
    output bucket_t                   target_next,
    output logic    [WIN_BUCKETS-1:0] moving,
    output logic    [WIN_BUCKETS-1:0] present,
    output logic                      outside,
    output logic    [  WIN_TICKS-1:0] old_bits,
    output logic                      cache_tail_valid,
    output logic    [   OFFSET_W-1:0] cache_tail
);

  localparam bit FINE_BEST = FAR_BUCKET_TICKS > BUCKET_TICKS;
  localparam int unsigned SEEK_W = FAR_SHIFT + 1;

  logic                   best_sent;
  logic                   cache_best_valid;
  logic [   OFFSET_W-1:0] cache_best;
  logic                   far_best_found;
  logic [            7:0] far_best_bucket;
  logic [   OFFSET_W-1:0] far_edge;
  logic [     SEEK_W-1:0] seek_sent;
  logic [     SEEK_W-1:0] seek_seen;
  logic                   seek_hit;
  logic [   OFFSET_W-1:0] seek_best;
  logic                   best_valid;
  logic [   OFFSET_W-1:0] best;
  logic [WIN_BUCKETS-1:0] probe_left;
  logic [            2:0] probes_out;

  // Best price from the cache, else the best far level. A window with levels and an empty cache
  // is left where it is, because its best level is not known.
  // Where a far bucket spans several window buckets, the engine looks up the offsets of the
  // nearest far bucket from its better edge until one holds a level. Otherwise the edge itself
  // lies in the bucket of the best level, which is all the placement needs.
  assign far_edge = (side == SIDE_ASK) ? OFFSET_W'(far_best_bucket) << FAR_SHIFT :
                    (OFFSET_W'(far_best_bucket) << FAR_SHIFT) | OFFSET_W'(FAR_BUCKET_TICKS - 1);
  assign far_seek = FINE_BEST && !cache_best_valid && far_best_found && old_bits == '0;
  assign seek_done = seek_hit || seek_sent[SEEK_W-1];
  assign probe_done = probe_left == '0 && probes_out == '0;

  always_comb begin
    best_valid = cache_best_valid || (far_best_found && old_bits == '0);
    if (cache_best_valid) begin
      best = cache_best;
    end else if (FINE_BEST) begin
      best = seek_best;
    end else begin
      best = far_edge;
    end
    target_next = target_of(side, old_bucket, best_valid, best);
    outside     = best_valid && outside_window(old_bucket, best);
  end

  // Ring buckets whose window bucket changes
  always_comb begin
    for (int unsigned ring = 0; ring < WIN_BUCKETS; ring++) begin
      moving[ring] = held_bucket(old_bucket, 2'(ring)) != held_bucket(target, 2'(ring));
    end
  end

  // Choose the planning request: the best far bucket, the seek of its best level, then a probe
  // of each entering bucket
  always_comb begin
    probe_ring = '0;
    for (int unsigned ring = WIN_BUCKETS; ring > 0; ring--) begin
      if (probe_left[ring-1]) begin
        probe_ring = 2'(ring - 1);
      end
    end
    take_best       = reading && !best_sent;
    take_seek       = seeking && !seek_hit && !seek_sent[SEEK_W-1];
    take_probe      = probing && probe_left != '0 && moving[probe_ring];
    req_op          = FAR_NEAREST;
    req_toward_high = 1'b1;
    if (take_best) begin
      req_offset      = (side == SIDE_ASK) ? '0 : '1;
      req_toward_high = (side == SIDE_ASK);
    end else if (take_seek) begin
      req_op = FAR_LOOKUP;
      req_offset = (side == SIDE_ASK) ? far_edge + OFFSET_W'(seek_sent) :
                                        far_edge - OFFSET_W'(seek_sent);
    end else begin
      req_offset = OFFSET_W'(held_bucket(target, probe_ring)) << BUCKET_SHIFT;
    end
  end

  // Planning steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_seen        <= 1'b0;
      best_seen      <= 1'b0;
      best_sent      <= 1'b0;
      probe_left     <= '0;
      probes_out     <= '0;
      far_best_found <= 1'b0;
      seek_sent      <= '0;
      seek_seen      <= '0;
      seek_hit       <= 1'b0;
    end else begin
      if (start) begin
        st_seen        <= 1'b0;
        best_seen      <= 1'b0;
        best_sent      <= 1'b0;
        far_best_found <= 1'b0;
      end
      if (req_load && take_best) begin
        best_sent <= 1'b1;
      end

      // Best far level of the nearest far bucket, the first lookup that hits
      if (reading) begin
        seek_sent <= '0;
        seek_seen <= '0;
        seek_hit  <= 1'b0;
      end else begin
        if (req_load && take_seek) begin
          seek_sent <= seek_sent + 1'b1;
        end
        if (rsp_seek && !seek_hit) begin
          seek_seen <= seek_seen + 1'b1;
          seek_hit  <= rsp_hit;
        end
      end
      if (choosing && target_next != old_bucket) begin
        probe_left <= '1;
      end else if (probing && probe_left != '0 && !moving[probe_ring]) begin
        probe_left[probe_ring] <= 1'b0;
      end else if (req_load && take_probe) begin
        probe_left[probe_ring] <= 1'b0;
      end
      probes_out <= probes_out + 3'(req_load && take_probe) - 3'(rsp_probe);
      if (st_take) begin
        st_seen <= 1'b1;
      end
      if (rsp_best) begin
        best_seen      <= 1'b1;
        far_best_found <= rsp_found;
      end
    end
  end

  // Plan data
  always_ff @(posedge clk) begin
    if (st_take) begin
      old_bucket       <= st_win_bucket[side];
      old_bits         <= st_bitmap[side][WIN_TICKS-1:0];
      cache_best_valid <= st_best_valid[side];
      cache_best       <= st_best[side];
      cache_tail_valid <= st_tail_valid[side];
      cache_tail       <= st_tail[side];
    end
    if (rsp_best) begin
      far_best_bucket <= rsp_bucket;
    end
    if (reading) begin
      seek_best <= far_edge;
    end else if (rsp_seek && !seek_hit && rsp_hit) begin
      seek_best <= (side == SIDE_ASK) ? far_edge + OFFSET_W'(seek_seen) :
                                        far_edge - OFFSET_W'(seek_seen);
    end
    if (choosing) begin
      target <= target_next;
    end
    if (rsp_probe) begin
      present[rsp_ring] <= rsp_found &&
          (rsp_bucket == 8'(OFFSET_W'(held_bucket(target, rsp_ring)) << BUCKET_SHIFT >> FAR_SHIFT));
    end
    if (choosing) begin
      present <= '0;
    end
  end

endmodule
