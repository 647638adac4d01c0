// Release fill list of a recentering engine

module gob_rc_fill
  import gob_pkg::*;
  import gob_recenter_pkg::*;
#(
    localparam int unsigned ROWS   = LVL_ROWS_PER_WIN,
    localparam int unsigned NEED_W = $clog2(ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Move of the side, planned in the cycle of plan
    input logic                      plan,
    input logic                      side,
    input bucket_t                   old_bucket,
    input bucket_t                   target,
    input logic    [WIN_BUCKETS-1:0] moving,
    input logic    [  WIN_TICKS-1:0] old_bits,
    input logic                      tail_valid,
    input logic    [   OFFSET_W-1:0] tail,

    // Far levels taken into the entering rows, one a cycle
    input logic                      take_valid,
    input logic       [OFFSET_W-1:0] take_offset,
    input gob_level_t                take_level,

    // Rows that stay, read on the second level port
    output logic                  walked,
    output logic [      ROWS-1:0] need,
    output logic [LVL_RROW_W-1:0] need_row,
    output logic [    NEED_W-1:0] need_count,
    input  logic                  read_sent,
    input  logic                  row_valid,
    input  logic [LVL_RROW_W-1:0] row_index,
    input  logic [ LVL_ROW_W-1:0] row_data,

    // List for the side_we slot
    output gob_pulled_t [PULL_LEVELS-1:0] fill_level,
    output logic        [   OFFSET_W-1:0] fill_from
);

  localparam int unsigned LIST_W = $clog2(PULL_LEVELS + 1);
  localparam int unsigned IDX_W = $clog2(PULL_LEVELS);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_TICKS);

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    gob_level_t          value;
  } entry_t;

  logic       [  WIN_TICKS-1:0] ordered;
  logic       [  WIN_TICKS-1:0] staying;
  logic       [  WIN_TICKS-1:0] past;
  logic       [  WIN_TICKS-1:0] left;
  logic       [   OFFSET_W-1:0] window_rank;
  pos_t                         tail_position;
  logic       [  WIN_SHIFT-1:0] first;
  logic                         found;
  logic       [   OFFSET_W-1:0] first_offset;
  logic                         stay_first;

  // Levels that stay, in price order, and the far levels taken, in price order
  entry_t     [PULL_LEVELS-1:0] stay;
  logic       [     LIST_W-1:0] stay_count;
  entry_t     [PULL_LEVELS-1:0] enter;
  logic       [     LIST_W-1:0] enter_count;
  logic                         take_past;
  logic                         taken;
  logic       [   OFFSET_W-1:0] taken_offset;
  gob_level_t                   taken_level;
  logic       [     LIST_W-1:0] take_place;

  // Order the old window's ring bits by price in the new window
  always_comb begin
    ordered = '0;
    for (int unsigned turn = 0; turn < WIN_BUCKETS; turn++) begin
      if (target[1:0] == 2'(turn)) begin
        for (int unsigned p = 0; p < WIN_TICKS; p++) begin
          if (side == SIDE_ASK) begin
            ordered[p] = old_bits[(turn*BUCKET_TICKS+p)%WIN_TICKS];
          end else begin
            ordered[p] = old_bits[(turn*BUCKET_TICKS+WIN_TICKS-1-p)%WIN_TICKS];
          end
        end
      end
    end
  end

  // Mark the buckets that stay
  always_comb begin
    for (int unsigned bucket = 0; bucket < WIN_BUCKETS; bucket++) begin
      logic [1:0] ring;
      ring = (side == SIDE_ASK) ? target[1:0] + 2'(bucket) : target[1:0] + 2'(WIN_BUCKETS - 1 - bucket);
      staying[bucket*BUCKET_TICKS+:BUCKET_TICKS] = {BUCKET_TICKS{!moving[ring]}};
    end
  end

  // Mark the positions past the cache tail. An empty cache takes the whole window.
  assign window_rank = (side == SIDE_ASK) ? OFFSET_W'(target) << BUCKET_SHIFT :
      OFFSET_W'(RANGE_TICKS - WIN_TICKS) - (OFFSET_W'(target) << BUCKET_SHIFT);
  assign tail_position = pos_t'(rank_of(side, tail)) - pos_t'(window_rank);

  always_comb begin
    if (!tail_valid || tail_position < 0) begin
      past = '1;
    end else if (tail_position >= pos_t'(WIN_TICKS - 1)) begin
      past = '0;
    end else begin
      past = {WIN_TICKS{1'b1}} << (WIN_SHIFT'(unsigned'(tail_position)) + 1'b1);
    end
  end

  // Find the best level left to list
  always_comb begin
    first = '0;
    found = 1'b0;
    for (int unsigned p = WIN_TICKS; p > 0; p--) begin
      if (left[p-1]) begin
        first = WIN_SHIFT'(p - 1);
        found = 1'b1;
      end
    end
    first_offset = (side == SIDE_ASK) ? (OFFSET_W'(target) << BUCKET_SHIFT) + OFFSET_W'(first) :
        (OFFSET_W'(target) << BUCKET_SHIFT) + OFFSET_W'(WIN_TICKS - 1) - OFFSET_W'(first);
  end

  // Walk the levels that stay, one a cycle, and note the rows to read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked     <= 1'b1;
      stay_count <= '0;
      need       <= '0;
      left       <= '0;
    end else if (plan) begin
      walked     <= 1'b0;
      stay_count <= '0;
      need       <= '0;
      left       <= ordered & staying & past;
    end else begin
      if (!walked) begin
        if (!found || stay_count == LIST_W'(PULL_LEVELS)) begin
          walked <= 1'b1;
        end else begin
          left[first]                             <= 1'b0;
          stay_count                              <= stay_count + 1'b1;
          need[first_offset[RING_W-1:LVL_SLOT_W]] <= 1'b1;
        end
      end
      if (read_sent) begin
        need[need_row] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!walked && !plan && found && stay_count != LIST_W'(PULL_LEVELS)) begin
      stay[stay_count].offset <= first_offset;
    end

    // Take each listed level from its row
    if (row_valid) begin
      for (int unsigned k = 0; k < PULL_LEVELS; k++) begin
        if (stay[k].offset[RING_W-1:LVL_SLOT_W] == row_index) begin
          stay[k].value <= row_data[32'(stay[k].offset[LVL_SLOT_W-1:0])*LEVEL_W+:LEVEL_W];
        end
      end
    end
  end

  // Pick the next row to read, lowest first
  always_comb begin
    need_row = '0;
    for (int unsigned row = ROWS; row > 0; row--) begin
      if (need[row-1]) begin
        need_row = LVL_RROW_W'(row - 1);
      end
    end
    need_count = NEED_W'(unsigned'($countones(need)));
  end

  // Register the far takes on entry, because they come from the response mux. A row asks for
  // its slot only once all its takes are answered, and the side_we slot reaches S11 at least ten
  // cycles later, so the extra cycle never delays the list.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= take_valid;
    end
    taken_offset <= take_offset;
    taken_level  <= take_level;
  end

  // Insert each taken level past the tail in price order, keeping the best PULL_LEVELS
  assign take_past = taken && taken_level.count != '0 && (!tail_valid || rank_of(
      side, taken_offset
  ) > rank_of(
      side, tail
  ));

  always_comb begin
    take_place = '0;
    for (int unsigned k = 0; k < PULL_LEVELS; k++) begin
      if (LIST_W'(k) < enter_count && rank_of(
              side, enter[k].offset
          ) < rank_of(
              side, taken_offset
          )) begin
        take_place = take_place + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || plan) begin
      enter_count <= '0;
    end else if (take_past && take_place < LIST_W'(PULL_LEVELS)) begin
      if (enter_count != LIST_W'(PULL_LEVELS)) begin
        enter_count <= enter_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_past && take_place < LIST_W'(PULL_LEVELS)) begin
      for (int unsigned k = 1; k < PULL_LEVELS; k++) begin
        if (LIST_W'(k) > take_place) begin
          enter[k] <= enter[k-1];
        end
      end
      enter[take_place] <= '{offset: taken_offset, value: taken_level};
    end
  end

  // Join the two runs. The buckets that stay and those that enter each sit together at one end
  // of the new window, and the levels that stay come first when the window moved toward the
  // worse prices.
  assign stay_first = (side == SIDE_ASK) == (target > old_bucket);

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < PULL_LEVELS; k++) begin
      logic   [LIST_W-1:0] lead;
      logic   [LIST_W-1:0] rest;
      entry_t              chosen;
      lead = stay_first ? stay_count : enter_count;
      rest = stay_first ? enter_count : stay_count;
      if (LIST_W'(k) < lead) begin
        chosen = stay_first ? stay[k] : enter[k];
        fill_level[k].valid <= 1'b1;
      end else begin
        chosen = stay_first ? enter[IDX_W'(LIST_W'(k)-lead)] : stay[IDX_W'(LIST_W'(k)-lead)];
        fill_level[k].valid <= LIST_W'(k) - lead < rest;
      end
      fill_level[k].offset <= chosen.offset;
      fill_level[k].value  <= chosen.value;
    end
  end

  // Follow the cache tail, or the best end of the range for an empty cache
  assign fill_from = tail_valid ? tail : (side == SIDE_ASK) ? OFFSET_W'(0) : OFFSET_W'(RANGE_TICKS - 1);

endmodule
