// Level store and read-modify-write

module gob_level
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
           gob_pipe_if.unit    pipe,
           gob_level_if.level  level,
           gob_refill_if.level refill,
           gob_win_if.reader   win,
           gob_far_if.level    far,
           gob_lvleng_if.level lvleng,
    output logic               init_done
);

  localparam int unsigned SIDES = 2;
  localparam int FWD_STAGES = 3;

  typedef logic [LVL_ADDR_W-1:0] row_addr_t;

  // New level of one candidate old level
  typedef struct packed {
    gob_level_t level;
    logic       overflow;
  } rmw_result_t;

  localparam int unsigned ADD_BLOCK = 8;

  // Add with a carry in over carry-select blocks of eight bits
  // The blocks are written out because synthesis built this add as one ripple chain.
  function automatic logic [QTY_W:0] qty_add(input logic [QTY_W-1:0] left,
                                             input logic [QTY_W-1:0] right, input logic carry_in);
    logic [    QTY_W:0] sum;
    logic               carry;
    logic [ADD_BLOCK:0] without;
    logic [ADD_BLOCK:0] with_carry;
    carry = carry_in;
    for (int unsigned block = 0; block < QTY_W / ADD_BLOCK; block++) begin
      without = {1'b0, left[block*ADD_BLOCK+:ADD_BLOCK]} + {1'b0, right[block*ADD_BLOCK+:ADD_BLOCK]};
      with_carry = {1'b0, left[block*ADD_BLOCK+:ADD_BLOCK]}
                 + {1'b0, right[block*ADD_BLOCK+:ADD_BLOCK]} + {{ADD_BLOCK{1'b0}}, 1'b1};
      sum[block*ADD_BLOCK+:ADD_BLOCK] = carry ? with_carry[ADD_BLOCK-1:0] : without[ADD_BLOCK-1:0];
      carry = carry ? with_carry[ADD_BLOCK] : without[ADD_BLOCK];
    end
    sum[QTY_W] = carry;
    return sum;
  endfunction

  // Add or reduce with saturation, and store an empty level as all zero
  // A reduce adds the complement with a carry in, so its carry out is set unless it underflows.
  function automatic rmw_result_t rmw_apply(input gob_level_t old_level, input logic add,
                                            input logic [QTY_W-1:0] operand, input logic cnt);
    logic        [QTY_W:0] qty_total;
    logic        [CNT_W:0] count_sum;
    logic        [CNT_W:0] count_diff;
    rmw_result_t           result;
    qty_total  = qty_add(old_level.qty, operand, !add);
    count_sum  = {1'b0, old_level.count} + {{CNT_W{1'b0}}, cnt};
    count_diff = {1'b0, old_level.count} - {{CNT_W{1'b0}}, cnt};
    result     = '0;
    if (add) begin
      result.level.qty   = qty_total[QTY_W] ? '1 : qty_total[QTY_W-1:0];
      result.level.count = count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
      result.overflow    = qty_total[QTY_W] || count_sum[CNT_W];
    end else begin
      result.level.qty   = qty_total[QTY_W] ? qty_total[QTY_W-1:0] : '0;
      result.level.count = count_diff[CNT_W] ? '0 : count_diff[CNT_W-1:0];
    end
    if (result.level.count == '0) begin
      result.level.qty = '0;
    end
    return result;
  endfunction

  gob_level_t                    far_value;
  logic                          far_full;
  logic        [      SIDES-1:0] ram_re;
  row_addr_t                     ram_raddr;
  logic        [  LVL_ROW_W-1:0] ram_rdata        [     SIDES];
  logic        [      SIDES-1:0] ram_re2;
  row_addr_t                     ram_raddr2;
  logic        [      SIDES-1:0] ram_gnt2;
  logic        [  LVL_ROW_W-1:0] ram_rdata2       [     SIDES];
  logic        [      SIDES-1:0] ram_we;
  row_addr_t                     ram_waddr;
  logic        [  LVL_ROW_W-1:0] ram_wdata;
  logic        [LVL_PER_ROW-1:0] ram_wmask;

  row_addr_t                     walk_row;

  logic                          slot_op_s7;
  logic                          rd_level_s8;
  logic                          rd_level_s9;
  logic                          rd_level_s10;
  logic                          rd_far_s8;
  logic                          rd_far_s9;
  logic                          rd_far_s10;
  logic                          read_op;
  logic                          eng_read;
  logic                          eng_write;
  logic                          eng_zero;
  logic                          eng_fill;
  logic                          in_far;
  logic                          level_write;
  logic                          take_level;
  logic                          take_far;
  gob_level_t                    stored_level;
  logic                          refill_shared;
  logic        [            1:0] refill_side_q;
  logic        [            1:0] refill_shared_q;

  logic                          rmw_op;
  logic        [  LVL_ROW_W-1:0] rmw_row;
  gob_level_t                    rmw_ram_level;
  gob_level_t                    rmw_old;
  rmw_result_t                   from_level;
  rmw_result_t                   from_far;
  rmw_result_t                   fresh;
  rmw_result_t                   from_written     [FWD_STAGES];
  rmw_result_t                   rmw_result;
  logic                          rmw_add;
  logic        [      QTY_W-1:0] rmw_operand;
  logic                          rmw_cnt;
  logic                          take_written;
  logic                          take_fresh;
  logic                          lane_match_q;
  logic                          take_lane;
  logic        [            1:0] level_write_q;
  logic                          after_drop;

  logic                          write_op_q;
  gob_level_t                    write_old_q;
  gob_level_t                    write_new_q;
  logic                          write_overflow_q;
  gob_level_t                    written_s12_q;
  gob_level_t                    written_s13_q;
  gob_level_t                    written          [FWD_STAGES];

  // Walk every row of both sides to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_row  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      walk_row <= walk_row + 1'b1;
      if (walk_row == row_addr_t'(LVL_ROWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Register the store choice of the side stage in S7
  // The no-far build reads every level from the level store.
  assign slot_op_s7 = pipe.s[7].valid && pipe.s[7].tracked && pipe.s[7].lvl_valid;
  assign far.rd = FAR_LEVELS && slot_op_s7 && win.rd_far;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_level_s8  <= 1'b0;
      rd_level_s9  <= 1'b0;
      rd_level_s10 <= 1'b0;
      rd_far_s8    <= 1'b0;
      rd_far_s9    <= 1'b0;
      rd_far_s10   <= 1'b0;
    end else begin
      rd_level_s8  <= slot_op_s7 && win.rd_level;
      rd_level_s9  <= rd_level_s8;
      rd_level_s10 <= rd_level_s9;
      rd_far_s8    <= far.rd;
      rd_far_s9    <= rd_far_s8;
      rd_far_s10   <= rd_far_s9;
    end
  end

  // Present the level read in S8 at row {ring row, book}, or the row an engine slot reads
  assign read_op = (!FAR_LEVELS || rd_level_s8) && pipe.s[8].valid && pipe.s[8].tracked
                && pipe.s[8].lvl_valid;
  assign eng_read = pipe.s[8].valid && pipe.s[8].kind == SLOT_ENGINE && pipe.s[8].eng.lvl_re;
  assign ram_raddr = eng_read ? {pipe.s[8].eng.rrow, pipe.s[8].eng.book}
                              : {pipe.s[8].offset[RING_W-1:LVL_SLOT_W], pipe.s[8].book};
  assign ram_re = eng_read ? {pipe.s[8].eng.side, !pipe.s[8].eng.side}
                           : {read_op && pipe.s[8].side, read_op && !pipe.s[8].side};

  // Hand the engine its row in S10
  assign lvleng.rvalid = pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE
                      && pipe.s[10].eng.lvl_re;
  assign lvleng.rdata = ram_rdata[pipe.s[10].eng.side];

  // Present the refill read on the second port, or the fill read of an engine slot
  // A refill of the very row that the main read presents takes the main read's data, because
  // the wrapper refuses the second port whenever both reads hit one sub-bank. Engine slots carry
  // no refill, and a fill read names a row that the move leaves in place, so it never meets the
  // engine's own row read.
  assign eng_fill = pipe.s[8].valid && pipe.s[8].kind == SLOT_ENGINE && pipe.s[8].eng.fill_re;
  assign ram_raddr2 = eng_fill ? {pipe.s[8].eng.fill_row, pipe.s[8].eng.book}
                               : {refill.rrow, refill.book};
  assign refill_shared = refill.req && ram_re[refill.side] && ram_raddr == ram_raddr2;
  assign ram_re2 = eng_fill ? {pipe.s[8].eng.side, !pipe.s[8].eng.side} : {
    refill.req && !refill_shared && refill.side, refill.req && !refill_shared && !refill.side
  };
  assign refill.gnt = refill.req && (refill_shared || ram_gnt2[refill.side]);

  // Hand the engine its fill row in S10
  assign lvleng.fill_valid = pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE
                          && pipe.s[10].eng.fill_re;
  assign lvleng.fill_data = ram_rdata2[pipe.s[10].eng.side];

  // Follow the refill to its data in S10
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_side_q   <= '0;
      refill_shared_q <= '0;
    end else begin
      refill_side_q   <= {refill_side_q[0], refill.side};
      refill_shared_q <= {refill_shared_q[0], refill_shared};
    end
  end

  assign refill.data = refill_shared_q[1] ? ram_rdata[refill_side_q[1]]
                                          : ram_rdata2[refill_side_q[1]];

  // Take the old level from the row or from a newer write in flight
  assign rmw_op = pipe.s[10].valid && pipe.s[10].tracked && pipe.s[10].lvl_valid;
  assign rmw_row = ram_rdata[pipe.s[10].side];

  always_comb begin
    rmw_ram_level = '0;
    for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
      if (pipe.s[10].offset[LVL_SLOT_W-1:0] == LVL_SLOT_W'(lane)) begin
        rmw_ram_level = rmw_row[lane*LEVEL_W+:LEVEL_W];
      end
    end
  end

  // Take far reads where the far store is built
  if (FAR_LEVELS) begin : g_far_inputs
    assign far_value = far.value;
    assign far_full  = far.full;
  end else begin : g_no_far_inputs
    assign far_value = '0;
    assign far_full  = 1'b0;
  end

  // Take the store that holds the level. When both were read, the level row's lane can hold
  // a window level at the same ring position, so the side stage picks one.
  assign take_level = !FAR_LEVELS || (rd_level_s10 && (!rd_far_s10 || !win.pick_far));
  assign take_far   = FAR_LEVELS && rd_far_s10 && (!rd_level_s10 || win.pick_far);

  // Match the row lane of the slot in S9 against the slot three ahead, one stage early
  // A slot behind a window placed by the slot two ahead can take the ring position of a tick
  // that the slot three ahead has just emptied in the old window. That write met the S8 read
  // of the row and the tick match misses it, so it is forwarded by ring position. The two
  // slots right ahead need no such forward, because the store choice is made in the window
  // that they leave. Windows never move without the far store.
  always_ff @(posedge clk) begin
    lane_match_q <= FAR_LEVELS && pipe.s[9].valid && pipe.s[9].tracked && pipe.s[9].lvl_valid
                 && pipe.s[12].valid && pipe.s[12].tracked && pipe.s[12].lvl_valid
                 && pipe.s[12].book == pipe.s[9].book && pipe.s[12].side == pipe.s[9].side
                 && pipe.s[12].offset[RING_W-1:0] == pipe.s[9].offset[RING_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_write_q <= '0;
    end else begin
      level_write_q <= {level_write_q[0], level_write};
    end
  end

  assign take_lane = take_level && lane_match_q && level_write_q[1];
  assign stored_level = (take_level && !take_lane ? rmw_ram_level : '0)
                      | (take_lane ? written[FWD_STAGES-1] : '0) | (take_far ? far_value : '0);

  always_comb begin
    rmw_old = stored_level;
    for (int k = 0; k < FWD_STAGES; k++) begin
      if (pipe.lvl_fwd_sel[k]) begin
        rmw_old = written[k];
      end
    end
  end

  // Prepare the change of the slot in S9, the quantity complemented for a reduce
  // The slot's fields move from S9 to S10 unchanged, and local copies keep the add select off
  // the hazard unit's register, which would otherwise drive every candidate's operand mux.
  always_ff @(posedge clk) begin
    rmw_add     <= pipe.s[9].lvl_add;
    rmw_operand <= pipe.s[9].lvl_add ? pipe.s[9].lvl_qty : ~pipe.s[9].lvl_qty;
    rmw_cnt     <= pipe.s[9].lvl_cnt;
  end

  // Apply the change to every candidate old level at once and select the result last
  // The store choice and the forwarding selects come from registers or early in S10, while the
  // level row, the far value and the written values arrive late, so no adder waits for a mux.
  // A level in neither store is new, and so is a level that the far store refuses in S11.
  assign from_level = rmw_apply(rmw_ram_level, rmw_add, rmw_operand, rmw_cnt);
  assign from_far = rmw_apply(far_value, rmw_add, rmw_operand, rmw_cnt);
  assign fresh = rmw_apply('0, rmw_add, rmw_operand, rmw_cnt);
  for (genvar k = 0; k < FWD_STAGES; k++) begin : g_from_written
    assign from_written[k] = rmw_apply(written[k], rmw_add, rmw_operand, rmw_cnt);
  end

  assign take_written = pipe.lvl_fwd_sel != '0;
  assign take_fresh   = !take_level && !take_far;

  always_comb begin
    rmw_result = '0;
    for (int k = 0; k < FWD_STAGES; k++) begin
      if (pipe.lvl_fwd_sel[k]) begin
        rmw_result = rmw_result | from_written[k];
      end
    end
    if (!take_written && take_level && !take_lane) begin
      rmw_result = rmw_result | from_level;
    end
    if (!take_written && take_lane) begin
      rmw_result = rmw_result | from_written[FWD_STAGES-1];
    end
    if (!take_written && take_far) begin
      rmw_result = rmw_result | from_far;
    end
    if (!take_written && take_fresh) begin
      rmw_result = rmw_result | fresh;
    end
  end

  assign after_drop = far_full && pipe.lvl_fwd_sel[0];

  // Register the result for the S11 write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_op_q       <= 1'b0;
      write_overflow_q <= 1'b0;
    end else begin
      write_op_q       <= rmw_op;
      write_overflow_q <= rmw_op && rmw_result.overflow && !after_drop;
    end
  end

  // Hold the write value at zero until the walk ends, because the walk writes it as its zero row
  // The reset term covers a one-cycle reset, which would otherwise leave the value of the cycle
  // before it for the walk's first write.
  always_ff @(posedge clk) begin
    write_old_q   <= after_drop ? '0 : rmw_old;
    write_new_q   <= !(rst_n && init_done) ? '0 : after_drop ? fresh.level : rmw_result.level;
    written_s12_q <= far_full ? '0 : write_new_q;
    written_s13_q <= written_s12_q;
  end

  // Values written by the slots in S11, S12 and S13
  assign written[0] = write_new_q;
  assign written[1] = written_s12_q;
  assign written[2] = written_s13_q;

  // Send the new level to the far store when the exact window puts it there
  assign in_far = FAR_LEVELS && win.in_far;
  assign level_write = write_op_q && !in_far;
  assign far.wr = write_op_q && in_far;
  assign far.new_level = write_new_q;

  // Write one level in S11, an engine row, or a zero row during the walk
  assign eng_write = pipe.s[11].valid && pipe.s[11].kind == SLOT_ENGINE && pipe.s[11].eng.lvl_we;
  assign eng_zero = eng_write && pipe.s[11].eng.lvl_zero;

  always_comb begin
    ram_wdata = {LVL_PER_ROW{write_new_q}};
    if (eng_zero) begin
      ram_wdata = '0;
    end else if (eng_write) begin
      ram_wdata = lvleng.wdata;
    end
  end

  always_comb begin
    if (!init_done) begin
      ram_waddr = walk_row;
      ram_wmask = '1;
    end else if (eng_write) begin
      ram_waddr = {pipe.s[11].eng.wrow, pipe.s[11].eng.book};
      ram_wmask = '1;
    end else begin
      ram_waddr = {pipe.s[11].offset[RING_W-1:LVL_SLOT_W], pipe.s[11].book};
      ram_wmask = '0;
      ram_wmask[pipe.s[11].offset[LVL_SLOT_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    if (!init_done || eng_zero) begin
      ram_we = '1;
    end else if (eng_write) begin
      ram_we = {pipe.s[11].eng.side, !pipe.s[11].eng.side};
    end else begin
      ram_we = {level_write && pipe.s[11].side, level_write && !pipe.s[11].side};
    end
  end

  // Report the level operation
  assign level.valid = write_op_q;
  assign level.old_level = write_old_q;
  assign level.new_level = write_new_q;
  assign level.overflow = write_overflow_q;
  assign level.far_full = far_full;

  // One store per side
  for (genvar side = 0; side < SIDES; side++) begin : g_store
    gob_ram_1r1w #(
        .DEPTH   (LVL_ROWS),
        .WIDTH   (LVL_ROW_W),
        .LANES   (LVL_PER_ROW),
        .READ2   (1'b1),
        .SUBBANKS(LVL_ROWS_PER_WIN)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (ram_re[side]),
        .raddr (ram_raddr),
        .rdata (ram_rdata[side]),
        .re2   (ram_re2[side]),
        .raddr2(ram_raddr2),
        .gnt2  (ram_gnt2[side]),
        .rdata2(ram_rdata2[side]),
        .we    (ram_we[side]),
        .waddr (ram_waddr),
        .wdata (ram_wdata),
        .wmask (ram_wmask)
    );
  end

endmodule
