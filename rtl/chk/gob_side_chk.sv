// Side stage checks

module gob_side_chk
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_done,
    input logic                           read_valid,
    input logic                           op,
    input logic                           side,
    input gob_topn_row_t                  row,
    input logic          [  BUCKET_W-1:0] win_bucket,
    input logic          [    RING_W-1:0] tail_rank,
    input gob_topn_row_t                  row_next,
    input logic          [    RING_W-1:0] tail_next,
    input logic          [    RING_W-1:0] tail_rank_next,
    input logic          [ WIN_TICKS-1:0] rank_bits,
    input logic                           refill_req,
    input logic                           refill_gnt,
    input logic          [LVL_RROW_W-1:0] refill_rrow,
    input logic                           view_valid,
    input logic          [           1:0] view_mask
);

  localparam int unsigned INDEX_W = $clog2(TOPN_CACHE);

  logic [ RING_W-1:0] entry_rank    [TOPN_CACHE];
  logic               sorted;
  logic               marked;
  logic [TOTAL_W-1:0] occupied;
  logic [TOTAL_W-1:0] ahead_of_tail;
  logic [TOTAL_W-1:0] shown_needed;
  logic [ RING_W-1:0] row_tail_rank;

  // Ranks of the cached levels after the slot
  always_comb begin
    sorted = 1'b1;
    marked = 1'b1;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      entry_rank[k] = rank_of_ring(row_next.cache.entry[k].offset[RING_W-1:0],
                                   row_next.win_bucket[WIN_BUCKET_W-1:0], side);
      if (USED_W'(k) < row_next.cache.used) begin
        marked = marked && rank_bits[entry_rank[k]];
        if (k > 0 && entry_rank[k] <= entry_rank[k-1]) begin
          sorted = 1'b0;
        end
      end
    end
  end

  // Rank of the tail the slot starts from
  always_comb begin
    row_tail_rank = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k + 1) == row.cache.used) begin
        row_tail_rank = rank_of_ring(row.cache.entry[k].offset[RING_W-1:0],
                                     row.win_bucket[WIN_BUCKET_W-1:0], side);
      end
    end
  end

  // Levels of the side and those up to the cache tail
  always_comb begin
    occupied      = TOTAL_W'(unsigned'($countones(rank_bits)));
    ahead_of_tail = '0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (row_next.cache.used != '0 && rank_bits[rank]
          && RING_W'(rank) <= entry_rank[INDEX_W'(row_next.cache.used - 1'b1)]) begin
        ahead_of_tail = ahead_of_tail + 1'b1;
      end
    end
    shown_needed = (row_next.total > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS)
                                                            : row_next.total;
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
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> ahead_of_tail == TOTAL_W'(row_next.cache.used));
  a_total_matches_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> occupied == row_next.total);

  // The tail kept for the refill search is the last cached level
  a_tail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used != '0
    |-> tail_next == row_next.cache.entry[row_next.cache.used-1'b1].offset[RING_W-1:0]);

  // The window and tail rank prepared ahead of the loop match the row it starts from
  a_window_kept :
  assert property (@(posedge clk) disable iff (!rst_n) op |-> win_bucket == row.win_bucket);
  a_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> TOTAL_W'(row.cache.used) <= row.total);
  a_tail_rank_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row.cache.used != '0 |-> tail_rank == row_tail_rank);
  a_tail_rank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used != '0
    |-> tail_rank_next == rank_of_ring(
      tail_next, row_next.win_bucket[WIN_BUCKET_W-1:0], side
  ));

  // A published view never runs short of levels that exist
  a_view_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    op |-> TOTAL_W'(row_next.cache.used) >= shown_needed);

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

  // The refill arrived too late to refill the cache completely
  c_cache_short :
  cover property (@(posedge clk) disable iff (!rst_n)
    op && row_next.cache.used < USED_W'(TOPN_CACHE)
       && TOTAL_W'(row_next.cache.used) < row_next.total);

endmodule
