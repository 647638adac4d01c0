// Bitmap search proof harness

module gob_encoders_fv
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned NTH = 5
) (
    input logic clk,

    // Bitmap row in ring order, window and start of the search
    input logic [   WIN_TICKS-1:0] ring,
    input logic [WIN_BUCKET_W-1:0] rotation,
    input logic                    side,
    input logic                    from_valid,
    input logic [      RING_W-1:0] from_ring
);

  typedef struct packed {
    logic [NTH-1:0]                 found;
    logic [NTH-1:0][LVL_RROW_W-1:0] rrow;
  } search_t;

  logic    [ WIN_TICKS-1:0] rank_bits;
  logic    [       NTH-1:0] found;
  logic    [LVL_RROW_W-1:0] rank_row  [NTH];
  logic    [LVL_RROW_W-1:0] rrow      [NTH];
  search_t                  spec;

  // Walk the window in price order from the best level and note the rows of the first levels
  // past the start. Position 0 is the window's lowest tick.
  function automatic search_t search(input logic [WIN_TICKS-1:0] bits,
                                     input logic [WIN_BUCKET_W-1:0] window, input logic bid_ask,
                                     input logic start_valid, input logic [RING_W-1:0] start_ring);
    search_t result;
    int unsigned count;
    logic [RING_W-1:0] start;
    logic [RING_W-1:0] from_position;
    logic [RING_W-1:0] position;
    logic [RING_W-1:0] tick;
    logic worse;
    result        = '0;
    count         = 0;
    start         = RING_W'(window) * RING_W'(BUCKET_TICKS);
    from_position = start_ring - start;
    for (int unsigned step = 0; step < WIN_TICKS; step++) begin
      position = (bid_ask == SIDE_ASK) ? RING_W'(step) : RING_W'(WIN_TICKS - 1 - step);
      tick     = position + start;
      worse    = (bid_ask == SIDE_ASK) ? position > from_position : position < from_position;
      if (bits[tick] && (!start_valid || worse)) begin
        if (count < NTH) begin
          result.found[count] = 1'b1;
          result.rrow[count]  = tick[RING_W-1:LVL_SLOT_W];
        end
        count++;
      end
    end
    return result;
  endfunction

  // Put the row in search rank order and search it as the side stage does
  always_comb begin
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      rank_bits[rank] = 1'b0;
      for (int unsigned tick = 0; tick < WIN_TICKS; tick++) begin
        if (rank_of_ring(RING_W'(tick), rotation, side) == RING_W'(rank) && ring[tick]) begin
          rank_bits[rank] = 1'b1;
        end
      end
    end
  end

  gob_bm_rowfind #(
      .NTH(NTH)
  ) u_rowfind (
      .rank_bits (rank_bits),
      .from_valid(from_valid),
      .from_rank (rank_of_ring(from_ring, rotation, side)),
      .found     (found),
      .rank_row  (rank_row)
  );

  always_comb begin
    for (int unsigned nth = 0; nth < NTH; nth++) begin
      rrow[nth] = ring_row_of_rank_row(rank_row[nth], rotation, side);
    end
  end

  assign spec = search(ring, rotation, side, from_valid, from_ring);

  // Find the best level and the next ones in price order
  a_found :
  assert property (@(posedge clk) found == spec.found);

  for (genvar nth = 0; nth < NTH; nth++) begin : g_nth
    a_row :
    assert property (@(posedge clk) !spec.found[nth] || rrow[nth] == spec.rrow[nth]);
  end

  // Reach a full search on each side
  c_bid_full :
  cover property (@(posedge clk) side == SIDE_BID && from_valid && spec.found[NTH-1]);

  c_ask_full :
  cover property (@(posedge clk) side == SIDE_ASK && from_valid && spec.found[NTH-1]);

endmodule
