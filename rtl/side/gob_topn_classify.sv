// Level operations of the slots ahead

module gob_topn_classify
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           gob_pipe_if.unit                pipe,
    input  logic                           own_set     [2],
    input  logic                           own_cached,
    input  logic                           own_open,
    input  logic                           from_written,
    input  logic            [BUCKET_W-1:0] win_bucket,
    input  logic                           s11_left,
    output logic            [   OLDER-1:0] new_level,
    output logic            [   OLDER-1:0] open_level,
    output logic                           open_s7
);

  logic [OLDER-1:0] same_tick;
  logic [OLDER-1:0] same_tick_s7;
  logic             occupied;
  logic             ahead_count;
  logic             new_s8;
  logic             new_s9;
  logic             new_s10;
  logic             open_s8;
  logic             open_s9;
  logic             open_s10;

  // Match the S6 level against the slots ahead of it
  always_comb begin
    for (int unsigned j = 0; j < OLDER; j++) begin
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

  // Take the tick's bit or cache entry from the row searched, then the newest count change ahead
  // of it. Only the S11 slot knows whether its removal empties the level, so an earlier removal
  // is taken to empty it.
  always_comb begin
    occupied = (in_window(pipe.s[7].offset, win_bucket) &&
                (from_written ? own_set[1] : own_set[0])) || own_cached;
    ahead_count = 1'b0;
    for (int j = int'(OLDER) - 1; j >= 0; j--) begin
      if (same_tick_s7[j] && pipe.s[8+j].lvl_cnt) begin
        occupied = pipe.s[8+j].lvl_add || (j == int'(OLDER) - 1 && s11_left);
        ahead_count = 1'b1;
      end
    end
  end

  // Leave open an ADD at an uncached far level above the window while uncached ones exist, unless
  // a slot ahead at the same tick decides it
  assign open_s7 = own_open && !ahead_count && pipe.s[7].lvl_add && pipe.s[7].lvl_cnt;

  // Carry a new level and an open one with the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_s8   <= 1'b0;
      new_s9   <= 1'b0;
      new_s10  <= 1'b0;
      open_s8  <= 1'b0;
      open_s9  <= 1'b0;
      open_s10 <= 1'b0;
    end else begin
      new_s8   <= pipe.s[7].lvl_add && pipe.s[7].lvl_cnt && !occupied && !open_s7;
      new_s9   <= new_s8;
      new_s10  <= new_s9;
      open_s8  <= open_s7;
      open_s9  <= open_s8;
      open_s10 <= open_s9;
    end
  end

  assign new_level  = {new_s8, new_s9, new_s10, 1'b0};
  assign open_level = {open_s8, open_s9, open_s10, 1'b0};

endmodule
