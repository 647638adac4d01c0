// Cache fill from the held refill rows

module gob_topn_fill
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                            enable,
    input  gob_topn_row_t                   row,
    input  logic             [OFFSET_W-1:0] tail,
    input  gob_tail_pos_t                   tail_pos,
    input  gob_cache_entry_t                next_entry     [TOPN_CACHE],
    input  logic             [  RING_W-1:0] next_rank      [TOPN_CACHE],
    input  logic             [  USED_W-1:0] next_count,
    output gob_topn_row_t                   row_filled,
    output logic             [OFFSET_W-1:0] tail_filled,
    output gob_tail_pos_t                   tail_pos_filled
);

  localparam int unsigned CACHE = TOPN_CACHE;

  logic              tail_inside;
  logic              open_start;
  logic              allowed;
  logic [ CACHE-1:0] skip;
  logic [  USED_W:0] skipped;
  logic [  USED_W:0] room;
  logic [  USED_W:0] added;
  logic [USED_W+1:0] source      [CACHE];

  // Fill behind a window tail, or from the window's start behind a cache that holds no window
  // level, up to the places left by the reserved ones
  assign tail_inside = row.cache.used != '0 && !tail_pos.above && !tail_pos.below;
  assign open_start = row.cache.used == '0 || tail_pos.above;
  assign allowed = enable && (tail_inside || open_start);

  // Skip the found levels that the slot's own loop has already cached. They are in rank order
  // and follow the tail the loop started from, so the skipped ones lead the list.
  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      skip[k] = USED_W'(k) < next_count && tail_inside && next_rank[k] <= tail_pos.rank;
    end
  end

  assign skipped = (USED_W + 1)'(unsigned'($countones(skip)));
  assign room = (USED_W + 1)'(CACHE) - (USED_W + 1)'(row.cache.used) - (USED_W + 1)'(reserved_of(
      row.far_above, row.cached_above
  ));

  always_comb begin
    added = '0;
    if (allowed && !room[USED_W] && (USED_W + 1)'(next_count) > skipped) begin
      added = (USED_W + 1)'(next_count) - skipped;
      if (added > room) begin
        added = room;
      end
    end
  end

  // Append the rest behind the tail
  always_comb begin
    row_filled      = row;
    tail_filled     = tail;
    tail_pos_filled = tail_pos;
    for (int unsigned k = 0; k < CACHE; k++) begin
      source[k] = (USED_W + 2)'(k) + (USED_W + 2)'(skipped) - (USED_W + 2)'(row.cache.used);
      if ((USED_W + 1)'(k) >= (USED_W + 1)'(row.cache.used)
          && (USED_W + 1)'(k) < (USED_W + 1)'(row.cache.used) + added) begin
        for (int unsigned m = 0; m < CACHE; m++) begin
          if (source[k] == (USED_W + 2)'(m)) begin
            row_filled.cache.entry[k] = next_entry[m];
            tail_filled = next_entry[m].offset;
            tail_pos_filled = '{above: 1'b0, below: 1'b0, rank: next_rank[m]};
          end
        end
      end
    end
    row_filled.cache.used = row.cache.used + USED_W'(added);
  end

endmodule
