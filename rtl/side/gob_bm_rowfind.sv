// Row of the nth set bit past a rank

module gob_bm_rowfind
  import gob_pkg::*;
#(
    parameter int unsigned NTH = 4
) (
    input  logic [    WIN_TICKS-1:0] rank_bits,
    input  logic                     from_valid,
    input  logic [       RING_W-1:0] from_rank,
    output logic [          NTH-1:0] found,
    output logic [   LVL_RROW_W-1:0] rank_row     [             NTH],
    output logic [$clog2(NTH+1)-1:0] running_count[LVL_ROWS_PER_WIN]
);

  localparam int unsigned ROWS = LVL_ROWS_PER_WIN;
  localparam int unsigned CAP = NTH;
  localparam int unsigned CAP_W = $clog2(NTH + 1);
  localparam int unsigned PREFIX_STEPS = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [WIN_TICKS-1:0] eligible;
  logic [    CAP_W-1:0] row_count[ROWS];
  logic [    CAP_W-1:0] running  [ROWS];

  // Keep only ranks past the start
  always_comb begin
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      eligible[rank] = rank_bits[rank] && (!from_valid || RING_W'(rank) > from_rank);
    end
  end

  // Count each row, saturated at the number of levels searched
  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      row_count[row] = (unsigned'($countones(eligible[row*LVL_PER_ROW+:LVL_PER_ROW])) >= CAP) ?
          CAP_W'(CAP) : CAP_W'(unsigned'($countones(eligible[row*LVL_PER_ROW+:LVL_PER_ROW])));
    end
  end

  // Count up the rows in rank order with a log-depth prefix of saturated sums
  always_comb begin
    logic [CAP_W-1:0] prefix[PREFIX_STEPS+1][ROWS];
    logic [  CAP_W:0] sum;
    for (int unsigned row = 0; row < ROWS; row++) begin
      prefix[0][row] = row_count[row];
    end
    for (int unsigned step = 0; step < PREFIX_STEPS; step++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (row >= (1 << step)) begin
          sum = {1'b0, prefix[step][row]} + {1'b0, prefix[step][row-(1<<step)]};
          prefix[step+1][row] = (sum >= (CAP_W + 1)'(CAP)) ? CAP_W'(CAP) : sum[CAP_W-1:0];
        end else begin
          prefix[step+1][row] = prefix[step][row];
        end
      end
    end
    for (int unsigned row = 0; row < ROWS; row++) begin
      running[row] = prefix[PREFIX_STEPS][row];
    end
  end

  assign running_count = running;

  // Pick the first row that reaches each count
  always_comb begin
    for (int unsigned nth = 0; nth < NTH; nth++) begin
      found[nth]    = running[ROWS-1] > CAP_W'(nth);
      rank_row[nth] = '0;
      for (int row = ROWS - 1; row >= 0; row--) begin
        if (running[row] > CAP_W'(nth)) begin
          rank_row[nth] = LVL_RROW_W'(unsigned'(row));
        end
      end
    end
  end

endmodule
