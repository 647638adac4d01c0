// Refill row pick at S7

module gob_topn_pick
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                              side,
    input  logic       [    WIN_BUCKET_W-1:0] rotation,
    input  logic       [        BUCKET_W-1:0] win_bucket,
    input  gob_cache_t                        cache,
    input  logic       [           OLDER-1:0] add_valid,
    input  logic       [           OLDER-1:0] removal_valid,
    input  logic       [        OFFSET_W-1:0] older_offset [OLDER],
    input  logic       [           OLDER-1:0] pick_valid,
    input  logic       [      LVL_RROW_W-1:0] pick_rrow    [OLDER],
    output logic                              from_valid,
    output logic       [          RING_W-1:0] from_rank,
    output logic       [       WIN_TICKS-1:0] add_bits,
    output logic       [       WIN_TICKS-1:0] drop_bits,
    output logic       [LVL_ROWS_PER_WIN-1:0] picked_rows
);

  localparam int unsigned BACK_W = $clog2(OLDER + 1);

  logic          [OFFSET_W-1:0] tail;
  logic          [   OLDER-1:0] ahead;
  logic          [  BACK_W-1:0] back;
  logic                         open;
  logic          [OFFSET_W-1:0] base;
  gob_tail_pos_t                base_pos;

  // Move the base back by one cached level for every new level in flight ahead of the tail,
  // because each of them can push the tail out of a full cache
  assign tail = tail_of(cache, '0);

  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      ahead[k] = add_valid[k] && cache.used != '0 &&
          key_of(older_offset[k], side) < key_of(tail, side);
    end
  end

  assign back = BACK_W'(unsigned'($countones(ahead)));
  assign open = cache.used == '0 || USED_W'(back) >= cache.used;

  always_comb begin
    base = tail;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      if (USED_W'(k) + USED_W'(back) + 1'b1 == cache.used) begin
        base = cache.entry[k].offset;
      end
    end
  end

  // Search past the base, from the window's start past a base above it, and nowhere past a base
  // below it
  assign base_pos   = pos_of(base, win_bucket, side);
  assign from_valid = !open && !base_pos.above;
  assign from_rank  = base_pos.below ? '1 : base_pos.rank;

  // Add the new window levels of the older slots in flight, and leave out the rows they picked.
  // Past a cache that ends above the window or is empty, take every removal in flight to empty
  // its level too. Such a cache waits for the far levels above the window, so its tail does
  // not follow the removals, and its first window rows must not be spent on levels that go.
  always_comb begin
    add_bits    = '0;
    drop_bits   = '0;
    picked_rows = '0;
    for (int unsigned k = 0; k < OLDER; k++) begin
      if (add_valid[k] && in_window(older_offset[k], win_bucket)) begin
        add_bits[rank_of_ring(older_offset[k][RING_W-1:0], rotation, side)] = 1'b1;
      end
      if (removal_valid[k] && !from_valid && in_window(older_offset[k], win_bucket)) begin
        drop_bits[rank_of_ring(older_offset[k][RING_W-1:0], rotation, side)] = 1'b1;
      end
      if (pick_valid[k]) begin
        picked_rows[rank_row_of_ring_row(pick_rrow[k], rotation, side)] = 1'b1;
      end
    end
  end

endmodule
