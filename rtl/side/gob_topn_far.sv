// Recenter triggers, far pulls and held views at S12

module gob_topn_far
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input  logic                            op,
    input  logic                            merge,
    input  logic                            side,
    input  logic          [   BUCKET_W-1:0] pre_win,
    input  logic          [    TOTAL_W-1:0] pre_far,
    input  logic          [    TOTAL_W-1:0] pre_above,
    input  logic          [WIN_BUCKETS-1:0] pre_buckets,
    input  logic          [   BUCKET_W-1:0] win_bucket,
    input  logic          [    TOTAL_W-1:0] total,
    input  logic          [    TOTAL_W-1:0] far_levels,
    input  logic          [    TOTAL_W-1:0] far_above,
    input  logic          [     USED_W-1:0] cached_above,
    input  logic                            owed,
    input  logic                            merge_held,
    input  gob_cache_t                      cache,
    input  logic          [WIN_BUCKETS-1:0] post_buckets,
    input  logic          [  WIN_TICKS-1:0] rank_bits,
    input  logic          [   OFFSET_W-1:0] tail,
    input  gob_tail_pos_t                   tail_pos,
    input  logic          [     USED_W-1:0] shown_used,
    input  logic          [     USED_W-1:0] kept_used       [2],
    input  logic          [    TOTAL_W-1:0] kept_total      [2],
    input  logic          [   OFFSET_W-1:0] kept_tail       [2],
    input  logic          [            1:0] publish,
    output logic                            trig,
    output logic                            trig_jump,
    output logic                            pull_req,
    output logic                            pull_side,
    output logic          [   OFFSET_W-1:0] pull_from,
    output logic                            pull_wait,
    output logic                            pull_second_req,
    output logic          [   OFFSET_W-1:0] pull_second_from,
    output logic                            pull_late,
    output logic          [            1:0] hold
);

  localparam int unsigned SIDES = 2;

  logic [         2:0] need_pre;
  logic [         2:0] need_post;
  logic [ TOTAL_W-1:0] cached_far;
  logic                window_past_tail;
  logic                far_past_tail;
  logic [  USED_W-1:0] reserved;
  logic [OFFSET_W-1:0] head_from;
  logic                pull_own;
  logic [OFFSET_W-1:0] own_from;
  logic                short_own;
  logic                owe_own;
  logic                ask_own;
  logic                hold_own;
  logic [   SIDES-1:0] kept_short;
  logic [   SIDES-1:0] hold_kept;

  // Ask for a recenter once each time the need of a side changes
  assign need_pre = recenter_need(pre_win, pre_far, pre_above, pre_buckets, side);
  assign need_post = recenter_need(win_bucket, far_levels, far_above, post_buckets, side);

  assign trig = FAR_LEVELS && op && need_post != '0 && need_post != need_pre;
  assign trig_jump = need_post[2];

  // Count the far levels in the cache, and look for a window level past its tail
  assign cached_far = far_count(win_bucket, cache);

  always_comb begin
    window_past_tail = 1'b0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (rank_bits[rank] && (cache.used == '0 || past_tail(RING_W'(rank), tail_pos))) begin
        window_past_tail = 1'b1;
      end
    end
  end

  // Pull the far levels of the reserved places from the last cached one, or from the better end
  // of the range when none is cached. Otherwise pull far levels past the tail when nothing in
  // the window follows it.
  assign reserved = reserved_of(far_above, cached_above);
  assign far_past_tail = !window_past_tail && far_levels > cached_far;

  assign head_from = offset_at(cache, cached_above, {OFFSET_W{side != SIDE_ASK}});

  // Ask for a pull only when far levels are missing. A view short of window levels is published
  // as it is and never waits, and the side checker flags it.
  assign short_own = TOTAL_W'(shown_used) < TOTAL_W'(TOPN_LEVELS) && TOTAL_W'(shown_used) < total;
  assign pull_own = FAR_LEVELS && (op || merge)
                 && (reserved != '0 || (cache.used < USED_W'(TOPN_CACHE) && far_past_tail));

  assign own_from = (reserved != '0) ? head_from
                  : (cache.used != '0) ? tail : {OFFSET_W{side != SIDE_ASK}};

  // Hold the slot's own side when its view waits for the pull, and while an earlier held view
  // of the side is owed and this view is still short, so that the pull's merge publishes it
  // once. The pull is asked for again in case the first request found the pull queue full. A
  // full view is published at once, because its levels have arrived, for example by the
  // release fill of a recentering.
  // A merge that would publish a held view still short holds it again, whichever level is
  // missing first.
  assign owe_own = FAR_LEVELS && (op ? owed : merge && (owed || merge_held)) && total != '0
                && short_own;
  assign ask_own = pull_own || owe_own;
  assign hold_own = publish[side] && ((pull_own && short_own) || owe_own);

  // Hold a side that the slot publishes but leaves alone, as a state change does, when its view
  // is short
  always_comb begin
    for (int unsigned other = 0; other < SIDES; other++) begin
      kept_short[other] = FAR_LEVELS
          && !((op || merge) && side == 1'(other))
          && TOTAL_W'(kept_used[other]) < TOTAL_W'(TOPN_LEVELS)
          && TOTAL_W'(kept_used[other]) < kept_total[other];
      hold_kept[other] = kept_short[other] && publish[other];
    end
  end

  always_comb begin
    hold = hold_kept;
    if (hold_own) begin
      hold[side] = 1'b1;
    end
  end

  // Report the slot's own held side first, then a held side it left alone, then its own pull
  always_comb begin
    pull_req  = ask_own;
    pull_side = side;
    pull_from = own_from;
    if (!hold_own) begin
      for (int other = SIDES - 1; other >= 0; other--) begin
        if (hold_kept[other]) begin
          pull_req  = 1'b1;
          pull_side = 1'(unsigned'(other));
          pull_from = kept_tail[other];
        end
      end
    end
  end

  // Name the other side as well when the slot holds both, so that every held view has a pull
  // of its own
  assign pull_second_req = hold[!pull_side] && pull_req;
  assign pull_second_from = (hold_own && !pull_side == side) ? own_from : kept_tail[!pull_side];

  assign pull_wait = hold != '0;
  assign pull_late = pull_wait && !merge;

endmodule
