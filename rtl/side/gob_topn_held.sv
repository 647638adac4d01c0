// Held refill rows and the next levels they show

module gob_topn_held
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_slot_t                           next_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  LVL_RROW_W-1:0] next_rrow,
    input  logic             [WIN_BUCKET_W-1:0] next_rotation,
    input  logic                                next_far,
    input  logic                                refill_valid,
    input  logic             [  LVL_RROW_W-1:0] refill_rrow,
    input  gob_level_t                          refill_lane  [LVL_PER_ROW],
    input  logic                                level_valid,
    input  logic             [       CNT_W-1:0] old_count,
    input  gob_level_t                          new_level,
    input  logic             [    BUCKET_W-1:0] win_bucket,
    input  logic             [     TOTAL_W-1:0] total,
    input  logic                                tail_valid,
    input  gob_tail_pos_t                       tail_pos,
    input  logic             [   WIN_TICKS-1:0] pre_rank_bits,
    input  logic             [      RING_W-1:0] own_rank,
    output gob_cache_entry_t                    next_entry   [ TOPN_CACHE],
    output logic             [      RING_W-1:0] next_rank    [ TOPN_CACHE],
    output logic             [      USED_W-1:0] next_count
);

  localparam int unsigned LANES = LVL_PER_ROW;
  localparam int unsigned ROWS = LVL_ROWS_PER_WIN;
  localparam int unsigned CANDIDATES = HELD_ROWS + 1;
  localparam int unsigned POS_W = $clog2(CANDIDATES * LANES + 1);
  localparam int unsigned GATHER = TOPN_CACHE + 1;

  // Tags of a held row
  typedef struct packed {
    logic                  valid;
    logic [BOOK_W-1:0]     book;
    logic                  side;
    logic [LVL_RROW_W-1:0] rrow;
  } held_tag_t;

  // Level write of the last S11 slot, applied to the held rows a cycle late
  typedef struct packed {
    logic              valid;
    logic [BOOK_W-1:0] book;
    logic              side;
    logic [RING_W-1:0] ring;
    gob_level_t        value;
  } held_write_t;

  logic                              refill_valid_s12;
  logic             [LVL_RROW_W-1:0] refill_rrow_s12;
  gob_level_t                        refill_lane_s12   [     LANES];
  logic                              level_valid_s12;
  logic             [     CNT_W-1:0] old_count_s12;
  gob_level_t                        new_level_s12;
  logic             [  BUCKET_W-1:0] win_bucket_s12;
  logic             [   TOTAL_W-1:0] total_s12;
  logic             [ WIN_TICKS-1:0] pre_rank_bits_s12;
  logic             [    RING_W-1:0] own_rank_s12;
  logic             [    BOOK_W-1:0] book;
  logic                              side;
  logic             [    RING_W-1:0] slot_ring;
  logic                              slot_op;
  logic                              slot_merge;
  logic                              slot_zero;
  logic                              slot_flush;
  logic                              slot_far;
  logic                              op;
  logic                              in_far;
  logic                              own_set;
  logic                              own_clear;
  logic                              find;
  held_write_t                       last_write;

  logic             [ HELD_ROWS-1:0] held_valid;
  held_tag_t                         held_tag          [ HELD_ROWS];
  gob_level_t                        held_lane         [ HELD_ROWS] [LANES];
  held_tag_t                         cand_tag          [CANDIDATES];
  gob_level_t                        cand_lane         [CANDIDATES] [LANES];
  logic             [LVL_RROW_W-1:0] next_cand_rrow    [CANDIDATES];
  logic             [CANDIDATES-1:0] next_match;
  logic             [CANDIDATES-1:0] next_same         [CANDIDATES];
  logic             [LVL_RROW_W-1:0] next_rank_row     [CANDIDATES];
  logic             [     LANES-1:0] next_own          [CANDIDATES];
  logic             [CANDIDATES-1:0] cand_match;
  logic             [CANDIDATES-1:0] cand_same         [CANDIDATES];
  logic             [LVL_RROW_W-1:0] cand_rank_row     [CANDIDATES];
  logic             [     LANES-1:0] cand_own          [CANDIDATES];
  logic             [CANDIDATES-1:0] usable;
  logic                              own_past;
  logic             [      ROWS-1:0] occupied_row;
  logic             [      ROWS-1:0] covered_row;
  logic             [     LANES-1:0] past_row          [      ROWS];
  logic             [CANDIDATES-1:0] blocked;
  logic             [     LANES-1:0] lane_bit          [CANDIDATES];
  logic             [     LANES-1:0] eligible          [CANDIDATES];
  gob_cache_entry_t                  ordered_entry     [CANDIDATES] [LANES];
  logic             [     POS_W-1:0] row_count         [CANDIDATES];
  logic             [     POS_W-1:0] row_base          [CANDIDATES];
  logic             [     POS_W-1:0] lane_pos          [CANDIDATES] [LANES];
  logic             [     POS_W-1:0] found_total;
  logic             [     LANES-1:0] open_lane         [CANDIDATES];
  logic             [LVL_RROW_W-1:0] own_row;
  logic             [     POS_W-1:0] own_place;
  logic                              own_found;
  logic                              own_open;
  gob_cache_entry_t                  own_entry;
  logic                              own_insert;
  logic                              own_cut;
  logic                              own_remove;
  logic                              own_patch;
  gob_cache_entry_t                  base_entry        [    GATHER];
  logic             [    RING_W-1:0] base_rank         [    GATHER];
  gob_cache_entry_t                  found_entry       [TOPN_CACHE];
  logic             [    RING_W-1:0] found_rank        [TOPN_CACHE];
  logic             [     POS_W-1:0] found_count;

  // Register what the S12 search needs. The search starts at the tail of the carried cache,
  // which is known only at S12 when the slot right ahead wrote the same side.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_op    <= 1'b0;
      slot_merge <= 1'b0;
      slot_zero  <= 1'b0;
      slot_flush <= 1'b0;
    end else begin
      slot_op <= next_slot.valid && next_slot.tracked && next_slot.lvl_valid
              && next_slot.kind != SLOT_ENGINE;
      slot_merge <= FAR_LEVELS && row_engine(next_slot) && next_slot.eng.pull_merge;
      slot_zero <= row_engine(next_slot) && next_slot.eng.side_zero;
      slot_flush <= next_slot.valid && next_slot.kind == SLOT_ENGINE && !next_slot.eng.pull_merge;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid_s12 <= 1'b0;
      level_valid_s12  <= 1'b0;
    end else begin
      refill_valid_s12 <= refill_valid;
      level_valid_s12  <= level_valid;
    end
  end

  always_ff @(posedge clk) begin
    refill_rrow_s12   <= refill_rrow;
    refill_lane_s12   <= refill_lane;
    old_count_s12     <= old_count;
    new_level_s12     <= new_level;
    win_bucket_s12    <= win_bucket;
    total_s12         <= total;
    pre_rank_bits_s12 <= pre_rank_bits;
    own_rank_s12      <= own_rank;
  end

  always_ff @(posedge clk) begin
    book <= slot_book(next_slot);
    side <= slot_side(next_slot);
    slot_ring <= next_slot.offset[RING_W-1:0];
    slot_far <= next_far;
  end

  // Classify the slot's own level operation as the loop does
  assign op        = slot_op && level_valid_s12;
  assign in_far    = FAR_LEVELS && total_s12 != '0 && slot_far;
  assign own_set   = op && old_count_s12 == '0 && new_level_s12.count != '0 && !in_far;
  assign own_clear = op && old_count_s12 != '0 && new_level_s12.count == '0 && !in_far;
  assign find      = (slot_op || slot_merge) && !slot_zero && !(FAR_LEVELS && total_s12 == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write.valid <= 1'b0;
    end else begin
      last_write.valid <= op && !in_far;
    end
  end

  always_ff @(posedge clk) begin
    last_write.book  <= book;
    last_write.side  <= side;
    last_write.ring  <= slot_ring;
    last_write.value <= new_level_s12;
  end

  // Gather the own refill row and the held rows, newest first, with the last slot's write
  always_comb begin
    cand_tag[0] = '{
        valid: refill_valid_s12 && (op || slot_merge),
        book: book,
        side: side,
        rrow: refill_rrow_s12
    };
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cand_lane[0][lane] = refill_lane_s12[lane];
    end
    for (int unsigned row = 0; row < HELD_ROWS; row++) begin
      cand_tag[row+1]       = held_tag[row];
      cand_tag[row+1].valid = held_valid[row];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cand_lane[row+1][lane] = held_lane[row][lane];
        if (last_write.valid && last_write.book == held_tag[row].book
            && last_write.side == held_tag[row].side
            && last_write.ring == {held_tag[row].rrow, LVL_SLOT_W'(lane)}) begin
          cand_lane[row+1][lane] = last_write.value;
        end
      end
    end
  end

  // Shift the rows along, and drop the rows of a book that an engine slot changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      for (int unsigned row = 0; row < HELD_ROWS; row++) begin
        held_valid[row] <= cand_tag[row].valid && !(slot_flush && cand_tag[row].book == book);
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

  // Compare the tags a cycle ahead
  always_comb begin
    next_cand_rrow[0] = next_rrow;
    next_match[0]     = 1'b1;
    for (int unsigned row = 1; row < CANDIDATES; row++) begin
      next_cand_rrow[row] = cand_tag[row-1].rrow;
      next_match[row] = cand_tag[row-1].book == slot_book(next_slot) &&
          cand_tag[row-1].side == slot_side(next_slot);
    end
    for (int unsigned row = 0; row < CANDIDATES; row++) begin
      next_rank_row[row] =
          rank_row_of_ring_row(next_cand_rrow[row], next_rotation, slot_side(next_slot));
      for (int unsigned newer = 0; newer < CANDIDATES; newer++) begin
        next_same[row][newer] = newer < row && next_cand_rrow[newer] == next_cand_rrow[row];
      end
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        next_own[row][slot_no] = next_slot.offset[RING_W-1:LVL_SLOT_W] == next_cand_rrow[row]
            && next_slot.offset[LVL_SLOT_W-1:0] == ((slot_side(next_slot) == SIDE_ASK) ?
            LVL_SLOT_W'(slot_no) : LVL_SLOT_W'(LANES - 1 - slot_no));
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_match    <= next_match;
    cand_same     <= next_same;
    cand_rank_row <= next_rank_row;
    cand_own      <= next_own;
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

  // Mark the ranks past the tail in the bitmap before the own level. The own level arrives late
  // from the level store, so it is applied to the levels found last.
  assign own_past = !tail_valid || past_tail(own_rank_s12, tail_pos);
  assign own_row  = own_rank_s12[RING_W-1:LVL_SLOT_W];

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        past_row[row][slot_no] = !tail_valid || past_tail(RING_W'(row * LANES + slot_no), tail_pos);
      end
      occupied_row[row] = |(pre_rank_bits_s12[row*LANES+:LANES] & past_row[row]);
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

  // Put each row's lanes in rank order, bids from the top lane
  always_comb begin
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        logic [LVL_SLOT_W-1:0] lane;
        lane = (side == SIDE_ASK) ? LVL_SLOT_W'(slot_no) : LVL_SLOT_W'(LANES - 1 - slot_no);
        ordered_entry[cand][slot_no].offset =
            offset_of_ring({cand_tag[cand].rrow, lane}, win_bucket_s12);
        ordered_entry[cand][slot_no].qty = cand_lane[cand][lane].qty;
        ordered_entry[cand][slot_no].count = cand_lane[cand][lane].count;
        lane_bit[cand][slot_no] = pre_rank_bits_s12[{cand_rank_row[cand], LVL_SLOT_W'(slot_no)}];
        open_lane[cand][slot_no] = usable[cand] && !blocked[cand]
                                && past_row[cand_rank_row[cand]][slot_no];
        eligible[cand][slot_no] = open_lane[cand][slot_no] && lane_bit[cand][slot_no];
      end
    end
  end

  // Place the eligible levels, and count those ahead of the own rank
  always_comb begin
    found_total = '0;
    own_place   = '0;
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      row_count[cand] = POS_W'(unsigned'($countones(eligible[cand])));
      found_total     = found_total + row_count[cand];
      if (cand_rank_row[cand] < own_row) begin
        own_place = own_place + row_count[cand];
      end else if (cand_rank_row[cand] == own_row) begin
        own_place = own_place +
            POS_W'(unsigned'($countones(eligible[cand] &
                                        ((LANES'(1'b1) << own_rank_s12[LVL_SLOT_W-1:0]) - 1'b1))));
      end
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

  // Find the own lane among the rows
  always_comb begin
    own_found = 1'b0;
    own_open  = 1'b0;
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
        if (cand_own[cand][slot_no]) begin
          own_found = own_found || eligible[cand][slot_no];
          own_open  = own_open || open_lane[cand][slot_no];
        end
      end
    end
  end

  // Gather the first levels in order, one more than the cache holds for a removal to close up
  always_comb begin
    for (int unsigned k = 0; k < GATHER; k++) begin
      base_entry[k] = '0;
      base_rank[k]  = '0;
      for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
        for (int unsigned slot_no = 0; slot_no < LANES; slot_no++) begin
          if (eligible[cand][slot_no] && lane_pos[cand][slot_no] == POS_W'(k)) begin
            base_entry[k] = base_entry[k] | ordered_entry[cand][slot_no];
            base_rank[k]  = base_rank[k] | {cand_rank_row[cand], LVL_SLOT_W'(slot_no)};
          end
        end
      end
    end
  end

  // Apply the own level. A new level in a row that no held row covers cuts the list there,
  // because the rest of that row is not seen.
  assign own_entry = '{
          offset: offset_of_ring(slot_ring, win_bucket_s12),
          qty: new_level_s12.qty,
          count: new_level_s12.count
      };
  assign own_insert = own_set && own_open && !own_found;
  assign own_cut = own_set && own_past && !covered_row[own_row];
  assign own_remove = own_clear && own_found;
  assign own_patch = op && !in_far && !own_clear && own_found;

  always_comb begin
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      found_entry[k] = base_entry[k];
      found_rank[k]  = base_rank[k];
      if (POS_W'(k) == own_place && (own_insert || own_patch)) begin
        found_entry[k] = own_entry;
        found_rank[k]  = own_rank_s12;
      end else if (POS_W'(k) > own_place && own_insert) begin
        found_entry[k] = base_entry[(k+GATHER-1)%GATHER];
        found_rank[k]  = base_rank[(k+GATHER-1)%GATHER];
      end else if (POS_W'(k) >= own_place && own_remove) begin
        found_entry[k] = base_entry[k+1];
        found_rank[k]  = base_rank[k+1];
      end
    end
  end

  always_comb begin
    found_count = found_total;
    if (!op && !slot_merge) begin
      found_count = '0;
    end else if (own_cut && own_place < found_total) begin
      found_count = own_place;
    end else if (own_insert) begin
      found_count = found_total + 1'b1;
    end else if (own_remove) begin
      found_count = found_total - 1'b1;
    end
  end

  assign next_count = (found_count > POS_W'(TOPN_CACHE)) ? USED_W'(TOPN_CACHE)
                                                      : USED_W'(found_count);

  assign next_entry = found_entry;
  assign next_rank = found_rank;

endmodule
