// Far sweeper checks

module gob_far_sweep_chk
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      read_back,
    input logic                      data_valid,
    input logic                      finish,
    input logic                      push,
    input logic     [FAR_BANK_W-1:0] bank,
    input far_row_t                  row,
    input logic                      pass,

    input logic                      plan_valid,
    input logic     [FAR_BANK_W-1:0] plan_bank,
    input far_row_t                  plan_row,
    input logic                      claim_valid,
    input logic     [FAR_BANK_W-1:0] claim_bank,
    input far_row_t                  claim_row,
    input logic                      s10_rd,
    input far_row_t                  s10_rows   [FAR_BANKS]
);

  localparam int unsigned PASS_ROWS = FAR_BANKS * FAR_ROWS;

  logic [FAR_BANK_W+FAR_ROW_AW-1:0] settle_next;

  // Every read the sweeper keeps comes back
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) read_back |-> data_valid);

  // Rows are settled in order, bank by bank, and the pass ends with the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_next <= '0;
    end else if (finish) begin
      settle_next <= settle_next + 1'b1;
    end
  end

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> ({bank, row} == settle_next));

  a_pass_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (pass == $past(
      finish && 32'(settle_next) == PASS_ROWS - 1
  )));

  // A clear never meets a main write, a main read or an engine write of its row
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> !(plan_valid && plan_bank == bank && plan_row == row)
             && !(claim_valid && claim_bank == bank && claim_row == row)
             && !(s10_rd && s10_rows[bank] == row));

  c_sweep_clears :
  cover property (@(posedge clk) disable iff (!rst_n) push);
  c_sweep_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass);

endmodule
