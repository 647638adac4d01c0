// Held view checks

module gob_side_view_chk
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic                          slot,
    input logic                          side,
    input logic          [          1:0] hold,
    input logic          [   USED_W-1:0] shown_used,
    input gob_topn_row_t                 row,
    input gob_tail_pos_t                 tail_pos,
    input logic          [WIN_TICKS-1:0] rank_bits
);

  logic [TOTAL_W-1:0] needed;
  logic               short;
  logic               window_past_tail;
  logic               far_first;

  // Depth that a full view of the slot's own side shows
  assign needed = (row.total > TOTAL_W'(TOPN_LEVELS)) ? TOTAL_W'(TOPN_LEVELS) : row.total;
  assign short  = TOTAL_W'(shown_used) < needed;

  // Look for an occupied window level past the cache tail
  always_comb begin
    window_past_tail = 1'b0;
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (rank_bits[rank] && (row.cache.used == '0 || past_tail(RING_W'(rank), tail_pos))) begin
        window_past_tail = 1'b1;
      end
    end
  end

  // Excuse a short view while places are reserved. More than eight far levels above the window,
  // all eight cached, leave none reserved, but such a view is full.
  assign far_first = reserved_of(row.far_above, row.cached_above) != '0;

  // Hold the slot's own side only when its first missing level is a far level
  a_held_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && slot && hold[side] && short |-> !window_past_tail || far_first);

  c_held_far :
  cover property (@(posedge clk) disable iff (!rst_n)
    init_done && slot && hold[side] && short && !window_past_tail);

endmodule
