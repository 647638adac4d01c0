// Global event counters

module gob_csr_count
  import gob_pkg::*;
#(
    parameter int unsigned INDEX_W    = 6,
    parameter bit          FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,

          gob_pipe_if.unit       pipe,
          gob_stat_if.csr        stat,
    input logic                  gap_s3,
    input logic                  exc_s6,
    input logic                  overflow_s12,
    input logic                  far_full_s12,
    input logic                  rc_stale,
    input logic            [1:0] excq_drop,
    input logic                  clear,

    input  logic [INDEX_W-1:0] rd_index,
    input  logic               rd_hi,
    input  logic               rd_latch,
    output logic               rd_mapped,
    output logic [       31:0] rd_data,

    output logic [15:0] slide_max,
    output logic [15:0] jump_max
);

  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned SLOTS = 2 ** INDEX_W;

  // Counter indices, as in the register header
  localparam int unsigned CNT_ACC_OTHER = 0;
  localparam int unsigned CNT_UNTRACKED = 8;
  localparam int unsigned CNT_SEQ_GAP = 9;
  localparam int unsigned CNT_STALL_REPLACE = 10;
  localparam int unsigned CNT_STALL_ENGINE = 11;
  localparam int unsigned CNT_STALL_REPLAY = 12;
  localparam int unsigned CNT_STALL_PARK_FULL = 13;
  localparam int unsigned CNT_UPD_SENT = 14;
  localparam int unsigned CNT_UPD_DIRECT = 15;
  localparam int unsigned CNT_UPD_CONFLATED = 16;
  localparam int unsigned CNT_KICK = 17;
  localparam int unsigned CNT_EXCQ_DROP = 18;
  localparam int unsigned CNT_STALL_CLEAR_WAIT = 19;
  localparam int unsigned CNT_TRIG_WAIT = 20;
  localparam int unsigned CNT_PULL_LATE = 21;
  localparam int unsigned CNT_SLIDE_DONE = 22;
  localparam int unsigned CNT_JUMP_DONE = 23;
  localparam int unsigned CNT_FAR_FULL_ENGINE = 24;
  localparam int unsigned CNT_GLOBAL_LAST = CNT_FAR_FULL_ENGINE;
  localparam int unsigned WAITS = CNT_GLOBAL_LAST - CNT_STALL_CLEAR_WAIT + 1;
  localparam int unsigned CNT_EXC_BASE = 32;
  localparam int unsigned EXC_REASONS = 32'(EXC_FAR_FULL);
  localparam int unsigned CNT_LEVEL_OVERFLOW = CNT_EXC_BASE + 32'(EXC_LEVEL_OVERFLOW);
  localparam int unsigned CNT_FAR_FULL = CNT_EXC_BASE + 32'(EXC_FAR_FULL);

  localparam logic [SLOTS-1:0] ONES = {SLOTS{1'b1}};
  localparam logic [SLOTS-1:0] PRESENT = (ONES >> (SLOTS - CNT_GLOBAL_LAST - 1))
                                       | ((ONES >> (SLOTS - EXC_REASONS)) << (CNT_EXC_BASE + 1));

  logic [ HALF_W-1:0] count_lo       [SLOTS];
  logic [ HALF_W-1:0] count_hi       [SLOTS];
  logic               carry_q        [SLOTS];
  logic [        1:0] inc            [SLOTS];
  logic [ HALF_W-1:0] read_hi;

  logic               new_s2;
  logic               trig_wait;
  logic               slide_done;
  logic               jump_done;
  logic [       15:0] rc_cycles;
  logic               new_s4;
  logic [INDEX_W-1:0] acc_index;
  logic [INDEX_W-1:0] exc_index;

  logic [ HALF_W-1:0] shadow_q;
  logic [INDEX_W-1:0] shadow_index_q;
  logic               shadow_ok_q;

  logic [  WAITS-1:0] wait_inc;
  logic [       15:0] slide_max_q;
  logic [       15:0] jump_max_q;

  // New input beats, one slot after issue
  assign new_s2 = pipe.s[2].valid && (pipe.s[2].kind == SLOT_EVENT) && !pipe.s[2].replay;
  assign new_s4 = pipe.s[4].valid && (pipe.s[4].kind == SLOT_EVENT) && !pipe.s[4].replay;
  assign acc_index = ((pipe.s[2].evt.etype >= EV_ADD) && (pipe.s[2].evt.etype <= EV_LIVE))
                   ? INDEX_W'(pipe.s[2].evt.etype) : INDEX_W'(CNT_ACC_OTHER);
  assign exc_index = INDEX_W'(CNT_EXC_BASE) + INDEX_W'(pipe.s[6].exc);

  // Take recentering pulses where the engines are built
  if (FAR_LEVELS) begin : g_recenter
    assign trig_wait  = stat.trig_wait;
    assign slide_done = stat.slide_done;
    assign jump_done  = stat.jump_done;
    assign rc_cycles  = stat.rc_cycles;
  end else begin : g_no_recenter
    assign trig_wait  = 1'b0;
    assign slide_done = 1'b0;
    assign jump_done  = 1'b0;
    assign rc_cycles  = '0;
  end

  // Gather waits, recentering and engine drops
  always_comb begin
    wait_inc = '0;
    wait_inc[CNT_STALL_CLEAR_WAIT-CNT_STALL_CLEAR_WAIT] = stat.stall_clear_wait;
    wait_inc[CNT_TRIG_WAIT-CNT_STALL_CLEAR_WAIT] = trig_wait;
    wait_inc[CNT_PULL_LATE-CNT_STALL_CLEAR_WAIT] = stat.pull_late;
    wait_inc[CNT_SLIDE_DONE-CNT_STALL_CLEAR_WAIT] = slide_done;
    wait_inc[CNT_JUMP_DONE-CNT_STALL_CLEAR_WAIT] = jump_done;
    wait_inc[CNT_FAR_FULL_ENGINE-CNT_STALL_CLEAR_WAIT] = rc_stale;
  end

  // Collect increments
  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      inc[index] = '0;
    end

    if (new_s2) begin
      inc[acc_index] = 2'd1;
    end
    inc[CNT_UNTRACKED]       = {1'b0, new_s4 && !pipe.s[4].tracked};
    inc[CNT_SEQ_GAP]         = {1'b0, gap_s3};
    inc[CNT_STALL_REPLACE]   = {1'b0, stat.stall_replace};
    inc[CNT_STALL_ENGINE]    = {1'b0, stat.stall_engine};
    inc[CNT_STALL_REPLAY]    = {1'b0, stat.stall_replay};
    inc[CNT_STALL_PARK_FULL] = {1'b0, stat.stall_park_full};
    inc[CNT_UPD_SENT]        = {1'b0, stat.upd_sent};
    inc[CNT_UPD_DIRECT]      = {1'b0, stat.upd_direct};
    inc[CNT_UPD_CONFLATED]   = {1'b0, stat.upd_conflated};
    inc[CNT_KICK]            = stat.kick;
    inc[CNT_EXCQ_DROP]       = excq_drop;

    for (int unsigned index = 0; index < WAITS; index++) begin
      inc[CNT_STALL_CLEAR_WAIT+index] = {1'b0, wait_inc[index]};
    end

    if (exc_s6) begin
      inc[exc_index] = 2'd1;
    end
    if (overflow_s12) begin
      inc[CNT_LEVEL_OVERFLOW] = inc[CNT_LEVEL_OVERFLOW] + 2'd1;
    end
    if (far_full_s12) begin
      inc[CNT_FAR_FULL] = inc[CNT_FAR_FULL] + 2'd1;
    end
  end

  // Keep the longest slide and jump
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slide_max_q <= '0;
      jump_max_q  <= '0;
    end else begin
      if (slide_done && rc_cycles > slide_max_q) begin
        slide_max_q <= rc_cycles;
      end
      if (jump_done && rc_cycles > jump_max_q) begin
        jump_max_q <= rc_cycles;
      end
    end
  end

  assign slide_max = slide_max_q;
  assign jump_max  = jump_max_q;

  // Count where a register exists. The carry out of the low half is registered and added to the
  // high half a cycle later, so the pipeline decode and a 64-bit carry never share a cycle. A
  // read adds a pending carry back in, so it sees the exact count.
  for (genvar index = 0; index < SLOTS; index++) begin : g_count
    if (PRESENT[index]) begin : g_on
      logic [HALF_W:0] low_sum;
      logic [HALF_W:0] low_plus[4];

      // Form every sum ahead, so the late increment only selects one
      for (genvar step = 0; step < 4; step++) begin : g_plus
        assign low_plus[step] = {1'b0, count_lo[index]} + (HALF_W + 1)'(unsigned'(step));
      end

      assign low_sum = low_plus[inc[index]];

      always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
          count_lo[index] <= '0;
          count_hi[index] <= '0;
          carry_q[index]  <= 1'b0;
        end else begin
          count_lo[index] <= low_sum[HALF_W-1:0];
          carry_q[index]  <= low_sum[HALF_W];
          count_hi[index] <= count_hi[index] + HALF_W'(carry_q[index]);
        end
      end
    end else begin : g_off
      assign count_lo[index] = '0;
      assign count_hi[index] = '0;
      assign carry_q[index]  = 1'b0;
    end
  end

  // Form the high half of the selected counter
  assign read_hi = count_hi[rd_index] + HALF_W'(carry_q[rd_index]);

  // Latch the upper half on a LO read
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow_ok_q    <= 1'b0;
      shadow_index_q <= '0;
      shadow_q       <= '0;
    end else if (rd_latch) begin
      shadow_ok_q    <= 1'b1;
      shadow_index_q <= rd_index;
      shadow_q       <= read_hi;
    end
  end

  // Read one half
  assign rd_mapped = PRESENT[rd_index];

  always_comb begin
    if (!rd_hi) begin
      rd_data = count_lo[rd_index];
    end else if (shadow_ok_q && (shadow_index_q == rd_index)) begin
      rd_data = shadow_q;
    end else begin
      rd_data = read_hi;
    end
  end

endmodule
