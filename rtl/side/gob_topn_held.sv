// Held refill rows and the next levels they show

module gob_topn_held
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                refill_valid,
    input  logic             [      BOOK_W-1:0] book,
    input  logic                                side,
    input  logic             [  LVL_RROW_W-1:0] refill_rrow,
    input  gob_level_t                          refill_lane  [LVL_PER_ROW],
    input  logic                                write_valid,
    input  logic             [      RING_W-1:0] write_ring,
    input  gob_level_t                          write_value,
    input  logic                                flush,
    input  logic             [      BOOK_W-1:0] flush_book,
    input  logic             [      BOOK_W-1:0] next_book,
    input  logic                                next_side,
    input  logic             [  LVL_RROW_W-1:0] next_rrow,
    input  logic             [WIN_BUCKET_W-1:0] next_rotation,
    input  logic                                find,
    input  logic             [    BUCKET_W-1:0] win_bucket,
    input  logic                                tail_valid,
    input  gob_tail_pos_t                       tail_pos,
    input  logic             [   WIN_TICKS-1:0] pre_rank_bits,
    input  logic             [      RING_W-1:0] own_rank,
    input  logic                                own_set,
    input  logic                                own_clear,
    output gob_cache_entry_t                    next_entry   [ TOPN_CACHE],
    output logic             [      RING_W-1:0] next_rank    [ TOPN_CACHE],
    output logic             [      USED_W-1:0] next_count
);

  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned ROWS = LVL_ROWS_PER_WIN;
  localparam int unsigned CANDIDATES = HELD_ROWS + 1;
  localparam int unsigned POS_W = $clog2(CANDIDATES * LANES + 1);

  // Tags of a held row
  typedef struct packed {
    logic                  valid;
    logic [BOOK_W-1:0]     book;
    logic                  side;
    logic [LVL_RROW_W-1:0] rrow;
  } held_tag_t;

  logic             [ HELD_ROWS-1:0] held_valid;
  held_tag_t                         held_tag      [ HELD_ROWS];
  gob_level_t                        held_lane     [ HELD_ROWS] [LANES];
  held_tag_t                         cand_tag      [CANDIDATES];
  gob_level_t                        cand_lane     [CANDIDATES] [LANES];
  logic             [CANDIDATES-1:0] usable;
  logic             [LVL_RROW_W-1:0] next_cand_rrow[CANDIDATES];
  logic             [CANDIDATES-1:0] next_match;
  logic             [CANDIDATES-1:0] next_same     [CANDIDATES];
  logic             [LVL_RROW_W-1:0] next_rank_row [CANDIDATES];
  logic             [CANDIDATES-1:0] cand_match;
  logic             [CANDIDATES-1:0] cand_same     [CANDIDATES];
  logic             [LVL_RROW_W-1:0] cand_rank_row [CANDIDATES];
  logic             [ WIN_TICKS-1:0] rank_bits;
  logic             [      ROWS-1:0] occupied_row;
  logic             [      ROWS-1:0] covered_row;
  logic             [     LANES-1:0] past_row      [      ROWS];
  logic             [CANDIDATES-1:0] blocked;
  logic             [     LANES-1:0] eligible      [CANDIDATES];
  gob_cache_entry_t                  ordered_entry [CANDIDATES] [LANES];
  logic             [     POS_W-1:0] row_count     [CANDIDATES];
  logic             [     POS_W-1:0] row_base      [CANDIDATES];
  logic             [     POS_W-1:0] lane_pos      [CANDIDATES] [LANES];
  logic             [     POS_W-1:0] found_total;
  gob_cache_entry_t                  found_entry   [TOPN_CACHE];
  logic             [    RING_W-1:0] found_rank    [TOPN_CACHE];

  // Patch a row with the level that the S11 slot writes
  function automatic gob_level_t patched(
      input gob_level_t lane, input held_tag_t tag, input logic [LVL_SLOT_W-1:0] lane_index,
      input logic valid, input logic [BOOK_W-1:0] write_book, input logic write_side,
      input logic [RING_W-1:0] ring, input gob_level_t value);
    if (valid && tag.valid && tag.book == write_book && tag.side == write_side
        && ring == {tag.rrow, lane_index}) begin
      return value;
    end
    return lane;
  endfunction

  // Take the S11 slot's own row and the rows held for it, newest first, all patched with the
  // slot's own level write
  always_comb begin
    cand_tag[0] = '{valid: refill_valid, book: book, side: side, rrow: refill_rrow};
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cand_lane[0][lane] = refill_lane[lane];
    end
    for (int unsigned row = 0; row < HELD_ROWS; row++) begin
      cand_tag[row+1]       = held_tag[row];
      cand_tag[row+1].valid = held_valid[row];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cand_lane[row+1][lane] = held_lane[row][lane];
      end
    end
    for (int unsigned row = 0; row < CANDIDATES; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cand_lane[row][lane] = patched(
          cand_lane[row][lane],
          cand_tag[row],
          LVL_SLOT_W'(lane),
          write_valid,
          book,
          side,
          write_ring,
          write_value
        );
      end
    end
  end

  // Shift the rows along, patched, and drop the rows of a book that an engine slot changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      for (int unsigned row = 0; row < HELD_ROWS; row++) begin
        held_valid[row] <= cand_tag[row].valid && !(flush && cand_tag[row].book == flush_book);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < HELD_ROWS; row++) begin
      held_tag[row] <= cand_tag[row];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        held_lane[row][lane] <= cand_lane[row][lane];
      end
    end
  end

  // Compare the tags a cycle ahead, for the slot now in S10 and the rows it will hold at S11,
  // so that the search starts from registered matches
  always_comb begin
    next_cand_rrow[0] = next_rrow;
    next_match[0]     = 1'b1;
    for (int unsigned row = 1; row < CANDIDATES; row++) begin
      next_cand_rrow[row] = cand_tag[row-1].rrow;
      next_match[row]     = cand_tag[row-1].book == next_book && cand_tag[row-1].side == next_side;
    end
    for (int unsigned row = 0; row < CANDIDATES; row++) begin
      next_rank_row[row] = rank_row_of_ring_row(next_cand_rrow[row], next_rotation, next_side);
      for (int unsigned newer = 0; newer < CANDIDATES; newer++) begin
        next_same[row][newer] = newer < row && next_cand_rrow[newer] == next_cand_rrow[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_match    <= next_match;
    cand_same     <= next_same;
    cand_rank_row <= next_rank_row;
  end

  // Keep the rows of the slot's book side, each row once
  always_comb begin
    for (int unsigned row = 0; row < CANDIDATES; row++) begin
      usable[row] = find && cand_tag[row].valid && cand_match[row];
      for (int unsigned newer = 0; newer < row; newer++) begin
        if (cand_tag[newer].valid && cand_match[newer] && cand_same[row][newer]) begin
          usable[row] = 1'b0;
        end
      end
    end
  end

  // Take the occupancy after the slot's own operation
  always_comb begin
    rank_bits = pre_rank_bits;
    if (own_set) begin
      rank_bits[own_rank] = 1'b1;
    end
    if (own_clear) begin
      rank_bits[own_rank] = 1'b0;
    end
  end

  // Mark the ranks past the tail, row by row
  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        past_row[row][slot_no] = !tail_valid || past_tail(RING_W'(row * LANES + slot_no), tail_pos);
      end
      occupied_row[row] = |(rank_bits[row*LANES+:LANES] & past_row[row]);
      covered_row[row]  = 1'b0;
      for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
        if (usable[cand] && cand_rank_row[cand] == LVL_RROW_W'(row)) begin
          covered_row[row] = 1'b1;
        end
      end
    end
  end

  // Stop at the first occupied row past the tail that no held row covers, because a level the
  // slot cannot see lies there
  always_comb begin
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      blocked[cand] = 1'b0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (LVL_RROW_W'(row) < cand_rank_row[cand] && occupied_row[row] && !covered_row[row]) begin
          blocked[cand] = 1'b1;
        end
      end
    end
  end

  // Put each row's lanes in rank order, bids from the top lane, and mark the levels past the tail
  always_comb begin
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        logic [LVL_SLOT_W-1:0] lane;
        lane = (side == SIDE_ASK) ? LVL_SLOT_W'(slot_no) : LVL_SLOT_W'(LANES - 1 - slot_no);
        ordered_entry[cand][slot_no].offset =
            offset_of_ring({cand_tag[cand].rrow, lane}, win_bucket);
        ordered_entry[cand][slot_no].qty = cand_lane[cand][lane].qty;
        ordered_entry[cand][slot_no].count = cand_lane[cand][lane].count;
        eligible[cand][slot_no] = usable[cand] && !blocked[cand]
                               && rank_bits[{cand_rank_row[cand], LVL_SLOT_W'(slot_no)}]
                               && past_row[cand_rank_row[cand]][slot_no];
      end
    end
  end

  // Place every eligible level: its row starts after the eligible levels of the rows ahead
  always_comb begin
    found_total = '0;
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      row_count[cand] = POS_W'(unsigned'($countones(eligible[cand])));
      found_total     = found_total + row_count[cand];
    end
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      row_base[cand] = '0;
      for (int unsigned other = 0; other < CANDIDATES; other++) begin
        if (usable[other] && cand_rank_row[other] < cand_rank_row[cand]) begin
          row_base[cand] = row_base[cand] + row_count[other];
        end
      end
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        lane_pos[cand][slot_no] = row_base[cand] +
            POS_W'(unsigned'($countones(eligible[cand] & ((LANES'(1'b1) << slot_no) - 1'b1))));
      end
    end
  end

  // Gather the first levels in order
  always_comb begin
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      found_entry[k] = '0;
      found_rank[k]  = '0;
      for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
        for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
          if (eligible[cand][slot_no] && lane_pos[cand][slot_no] == POS_W'(k)) begin
            found_entry[k] = found_entry[k] | ordered_entry[cand][slot_no];
            found_rank[k]  = found_rank[k] | {cand_rank_row[cand], LVL_SLOT_W'(slot_no)};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_count <= '0;
    end else begin
      next_count <= (found_total > POS_W'(TOPN_CACHE)) ? USED_W'(TOPN_CACHE) : USED_W'(found_total);
    end
  end

  always_ff @(posedge clk) begin
    next_entry <= found_entry;
    next_rank  <= found_rank;
  end

endmodule
