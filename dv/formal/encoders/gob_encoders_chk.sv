// Bitmap search checks against a walk in rank order

module gob_encoders_chk
  import gob_pkg::*;
#(
    parameter int unsigned NTH = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic [ WIN_TICKS-1:0] rank_bits,
    input logic                  from_valid,
    input logic [    RING_W-1:0] from_rank,
    input logic [       NTH-1:0] found,
    input logic [LVL_RROW_W-1:0] rank_row  [NTH]
);

  logic                  known;
  logic [       NTH-1:0] spec_found;
  logic [LVL_RROW_W-1:0] spec_row   [NTH];

  // Walk the ranks from the best level and note the rows of the first levels past the start
  always_comb begin
    int unsigned count;
    count      = 0;
    spec_found = '0;
    for (int unsigned nth = 0; nth < NTH; nth++) begin
      spec_row[nth] = '0;
    end
    for (int unsigned rank = 0; rank < WIN_TICKS; rank++) begin
      if (rank_bits[rank] && (!from_valid || rank > 32'(from_rank))) begin
        if (count < NTH) begin
          spec_found[count] = 1'b1;
          spec_row[count]   = LVL_RROW_W'(rank >> LVL_SLOT_W);
        end
        count++;
      end
    end
  end

  // Check only searches of known rows, as rows of idle slots can be undefined
  assign known = init_done && !$isunknown({rank_bits, from_valid, from_rank});

  // Find the best level and the next ones in rank order
  a_found :
  assert property (@(posedge clk) disable iff (!rst_n) known |-> found == spec_found);

  for (genvar nth = 0; nth < NTH; nth++) begin : g_nth
    a_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      known && spec_found[nth] |-> rank_row[nth] == spec_row[nth]);
  end

endmodule
