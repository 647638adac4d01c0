// Cover points of the exception queue

module gob_cover_excq
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           exc_s6,
    input gob_exc_e       reason_s6,
    input logic     [3:0] etype_s6,
    input logic           late_s12,
    input gob_exc_e       late_reason,
    input logic     [1:0] drop
);

  covergroup cp07_replace_rejected with function sample (gob_exc_e reason);
    reason_cp: coverpoint reason {
      bins unknown_id = {EXC_UNKNOWN_ID};
      bins qty_mismatch = {EXC_QTY_MISMATCH};
      bins price_range = {EXC_PRICE_RANGE};
    }
  endgroup

  covergroup cp08_exception_reason with function sample (gob_exc_e reason);
    reason_cp: coverpoint reason {
      bins unknown_id = {EXC_UNKNOWN_ID};
      bins duplicate_add = {EXC_DUPLICATE_ADD};
      bins table_full = {EXC_TABLE_FULL};
      bins price_range = {EXC_PRICE_RANGE};
      bins bad_type = {EXC_BAD_TYPE};
      bins qty_mismatch = {EXC_QTY_MISMATCH};
      bins level_overflow = {EXC_LEVEL_OVERFLOW};
      bins far_full = {EXC_FAR_FULL};
    }
  endgroup

  covergroup cp09_queue_drop with function sample (logic [1:0] dropped);
    dropped_cp: coverpoint dropped {bins dropped_entry = {[1 : 3]};}
  endgroup

  covergroup cp10_two_in_one_cycle with function sample (logic hit);
    hit_cp: coverpoint hit {bins reject_and_overflow = {1'b1};}
  endgroup

  cp07_replace_rejected cp07 = new();
  cp08_exception_reason cp08 = new();
  cp09_queue_drop       cp09 = new();
  cp10_two_in_one_cycle cp10 = new();

  // Sample each queued entry and each drop
  always @(posedge clk) begin
    if (rst_n) begin
      if (exc_s6) begin
        cp08.sample(reason_s6);
        if (etype_s6 == EV_REPLACE) begin
          cp07.sample(reason_s6);
        end
      end
      if (late_s12) begin
        cp08.sample(late_reason);
      end
      if (drop != '0) begin
        cp09.sample(drop);
      end
      if (exc_s6 && late_s12 && late_reason == EXC_LEVEL_OVERFLOW) begin
        cp10.sample(1'b1);
      end
    end
  end

endmodule
