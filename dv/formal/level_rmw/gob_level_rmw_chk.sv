// Level update checks against a one-at-a-time model

module gob_level_rmw_chk
  import gob_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input gob_slot_t  slot_s6,
    input gob_slot_t  slot_s10,
    input gob_slot_t  slot_s11,
    input logic       level_valid,
    input gob_level_t old_level,
    input gob_level_t new_level,
    input logic       overflow
);

  localparam int unsigned KEY_W = 1 + BOOK_W + OFFSET_W;

  gob_level_t shadow            [logic [KEY_W-1:0]];
  logic       op_s6;
  logic       op_s10;
  logic       op_s11;
  logic       zero_s11;
  gob_level_t expect_old_q;
  gob_level_t expect_new_q;
  logic       expect_overflow_q;

  assign op_s6 = slot_s6.valid && slot_s6.tracked && slot_s6.lvl_valid;
  assign op_s10 = slot_s10.valid && slot_s10.tracked && slot_s10.lvl_valid;
  assign op_s11 = slot_s11.valid && slot_s11.tracked && slot_s11.lvl_valid;

  // Empty the levels of a ring row that a CLEAR zeroes
  // A CLEAR parks its book's events until every row is zeroed, so no operation of the book is in
  // S10 with the zero slot. Recentering rows are not modelled, because a level keeps its offset
  // when it moves between the window and the far store.
  assign zero_s11 = slot_s11.valid && slot_s11.kind == SLOT_ENGINE && slot_s11.engine == ENG_SNAP
                 && slot_s11.eng.lvl_we && slot_s11.eng.lvl_zero;

  // Apply each level operation in slot order to a store that starts empty after reset
  always @(posedge clk) begin
    logic       [KEY_W-1:0] key;
    gob_level_t             prior;
    gob_level_t             next;
    logic       [  QTY_W:0] qty_wide;
    logic       [  CNT_W:0] count_wide;
    if (!rst_n) begin
      shadow.delete();
      expect_overflow_q <= 1'b0;
    end else begin
      if (zero_s11) begin
        foreach (shadow[stored_key]) begin
          if (stored_key[OFFSET_W+:BOOK_W] == slot_s11.eng.book
              && stored_key[RING_W-1:LVL_SLOT_W] == slot_s11.eng.wrow) begin
            shadow.delete(stored_key);
          end
        end
      end

      if (op_s10) begin
        key   = {slot_s10.side, slot_s10.book, slot_s10.offset};
        prior = shadow.exists(key) ? shadow[key] : '0;
        expect_overflow_q <= 1'b0;
        if (slot_s10.lvl_add) begin
          qty_wide   = (QTY_W + 1)'(prior.qty) + (QTY_W + 1)'(slot_s10.lvl_qty);
          count_wide = (CNT_W + 1)'(prior.count) + (CNT_W + 1)'(slot_s10.lvl_cnt);
          expect_overflow_q <= qty_wide[QTY_W] || count_wide[CNT_W];
          next.qty   = qty_wide[QTY_W] ? '1 : qty_wide[QTY_W-1:0];
          next.count = count_wide[CNT_W] ? '1 : count_wide[CNT_W-1:0];
        end else begin
          next.qty = (prior.qty > slot_s10.lvl_qty) ? prior.qty - slot_s10.lvl_qty : '0;
          next.count = (prior.count > CNT_W'(slot_s10.lvl_cnt))
                     ? prior.count - CNT_W'(slot_s10.lvl_cnt) : '0;
        end
        if (next.count == '0) begin
          next = '0;
        end
        shadow[key] = next;
        expect_old_q <= prior;
        expect_new_q <= next;
      end
    end
  end

  // Take the operations at S10 as the order table gave them, captured at S6
  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_s6 |-> ##4 op_s10 && slot_s10.book == $past(
      slot_s6.book, 4
  ) && slot_s10.side == $past(
      slot_s6.side, 4
  ) && slot_s10.offset == $past(
      slot_s6.offset, 4
  ) && slot_s10.lvl_add == $past(
      slot_s6.lvl_add, 4
  ) && slot_s10.lvl_qty == $past(
      slot_s6.lvl_qty, 4
  ) && slot_s10.lvl_cnt == $past(
      slot_s6.lvl_cnt, 4
  ));

  a_stream_source :
  assert property (@(posedge clk) disable iff (!rst_n) op_s10 |-> $past(op_s6, 4));

  // Report a level operation exactly for each operation slot
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> level_valid == op_s11);

  // Match the one-at-a-time result
  a_new_level :
  assert property (@(posedge clk) disable iff (!rst_n) op_s11 |-> new_level == expect_new_q);

  a_old_level :
  assert property (@(posedge clk) disable iff (!rst_n) op_s11 |-> old_level == expect_old_q);

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) op_s11 |-> overflow == expect_overflow_q);

endmodule
