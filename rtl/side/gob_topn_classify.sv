// New levels of the slots ahead

module gob_topn_classify
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           gob_pipe_if.unit                pipe,
    input  logic                           own_set     [2],
    input  logic                           from_written,
    input  logic            [BUCKET_W-1:0] win_bucket,
    input  logic                           s11_left,
    output logic            [   OLDER-1:0] new_level
);

  localparam int unsigned MATCHED = OLDER - 1;

  logic [MATCHED-1:0] same_tick;
  logic [MATCHED-1:0] same_tick_s7;
  logic               op_s7;
  logic               occupied;
  logic [  OLDER-1:0] new_q;

  // Match the S6 level against the four slots ahead of it. The fifth one, in S12 at S7, is of the
  // same side only when the row written in the last cycle is searched, which holds its bit.
  always_comb begin
    for (int unsigned j = 0; j < MATCHED; j++) begin
      same_tick[j] = pipe.s[7+j].valid && pipe.s[7+j].tracked && pipe.s[7+j].lvl_valid
                  && pipe.s[7+j].kind != SLOT_ENGINE && pipe.s[7+j].book == pipe.s[6].book
                  && pipe.s[7+j].side == pipe.s[6].side
                  && pipe.s[7+j].offset == pipe.s[6].offset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_tick_s7 <= '0;
    end else begin
      same_tick_s7 <= same_tick;
    end
  end

  // Take the tick's bit from the row searched, then the newest count change ahead of it. Only the
  // S11 slot knows whether its removal empties the level, so an earlier removal is taken to
  // empty it. The bit is set for every ADD that may make a new level.
  assign op_s7 = pipe.s[7].valid && pipe.s[7].tracked && pipe.s[7].lvl_valid
              && pipe.s[7].kind != SLOT_ENGINE;

  always_comb begin
    occupied = in_window(pipe.s[7].offset, win_bucket) && (from_written ? own_set[1] : own_set[0]);
    for (int j = int'(MATCHED) - 1; j >= 0; j--) begin
      if (same_tick_s7[j] && pipe.s[8+j].lvl_cnt) begin
        occupied = pipe.s[8+j].lvl_add || (j == int'(MATCHED) - 1 && s11_left);
      end
    end
  end

  // Carry the bit with the slot to S12
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_q <= '0;
    end else begin
      new_q <= {new_q[OLDER-2:0], op_s7 && pipe.s[7].lvl_add && pipe.s[7].lvl_cnt && !occupied};
    end
  end

  assign new_level = new_q;

endmodule
