// Global event counters

module gob_csr_count
  import gob_pkg::*;
#(
    parameter int unsigned INDEX_W = 6
) (
    input logic clk,
    input logic rst_n,

          gob_pipe_if.unit       pipe,
          gob_stat_if.csr        stat,
    input logic                  exc_s6,
    input logic                  overflow_s12,
    input logic            [1:0] excq_drop,
    input logic                  clear,

    input  logic [INDEX_W-1:0] rd_index,
    input  logic               rd_hi,
    input  logic               rd_latch,
    output logic               rd_mapped,
    output logic [       31:0] rd_data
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
  localparam int unsigned CNT_EXC_BASE = 32;
  localparam int unsigned EXC_REASONS = 32'(EXC_FAR_FULL);
  localparam int unsigned CNT_LEVEL_OVERFLOW = CNT_EXC_BASE + 32'(EXC_LEVEL_OVERFLOW);

  localparam logic [SLOTS-1:0] ONES = {SLOTS{1'b1}};
  localparam logic [SLOTS-1:0] PRESENT = (ONES >> (SLOTS - CNT_EXCQ_DROP - 1))
                                       | ((ONES >> (SLOTS - EXC_REASONS)) << (CNT_EXC_BASE + 1));

  logic [COUNTER_W-1:0] count          [SLOTS];
  logic [          1:0] inc            [SLOTS];

  logic                 new_s2;
  logic                 new_s4;
  logic [  INDEX_W-1:0] acc_index;
  logic [  INDEX_W-1:0] exc_index;

  logic [   HALF_W-1:0] shadow_q;
  logic [  INDEX_W-1:0] shadow_index_q;
  logic                 shadow_ok_q;

  // New input beats, one slot after issue
  assign new_s2 = pipe.s[2].valid && (pipe.s[2].kind == SLOT_EVENT) && !pipe.s[2].replay;
  assign new_s4 = pipe.s[4].valid && (pipe.s[4].kind == SLOT_EVENT) && !pipe.s[4].replay;
  assign acc_index = ((pipe.s[2].evt.etype >= EV_ADD) && (pipe.s[2].evt.etype <= EV_LIVE))
                   ? INDEX_W'(pipe.s[2].evt.etype) : INDEX_W'(CNT_ACC_OTHER);
  assign exc_index = INDEX_W'(CNT_EXC_BASE) + INDEX_W'(pipe.s[6].exc);

  // Collect increments
  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      inc[index] = '0;
    end

    if (new_s2) begin
      inc[acc_index] = 2'd1;
    end
    inc[CNT_UNTRACKED]       = {1'b0, new_s4 && !pipe.s[4].tracked};
    inc[CNT_SEQ_GAP]         = {1'b0, new_s4 && pipe.s[4].gap};
    inc[CNT_STALL_REPLACE]   = {1'b0, stat.stall_replace};
    inc[CNT_STALL_ENGINE]    = {1'b0, stat.stall_engine};
    inc[CNT_STALL_REPLAY]    = {1'b0, stat.stall_replay};
    inc[CNT_STALL_PARK_FULL] = {1'b0, stat.stall_park_full};
    inc[CNT_UPD_SENT]        = {1'b0, stat.upd_sent};
    inc[CNT_UPD_DIRECT]      = {1'b0, stat.upd_direct};
    inc[CNT_UPD_CONFLATED]   = {1'b0, stat.upd_conflated};
    inc[CNT_KICK]            = stat.kick;
    inc[CNT_EXCQ_DROP]       = excq_drop;

    if (exc_s6) begin
      inc[exc_index] = 2'd1;
    end
    if (overflow_s12) begin
      inc[CNT_LEVEL_OVERFLOW] = inc[CNT_LEVEL_OVERFLOW] + 2'd1;
    end
  end

  // Count where a register exists
  for (genvar index = 0; index < SLOTS; index++) begin : g_count
    if (PRESENT[index]) begin : g_on
      always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
          count[index] <= '0;
        end else begin
          count[index] <= count[index] + COUNTER_W'(inc[index]);
        end
      end
    end else begin : g_off
      assign count[index] = '0;
    end
  end

  // Latch the upper half on a LO read
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow_ok_q    <= 1'b0;
      shadow_index_q <= '0;
      shadow_q       <= '0;
    end else if (rd_latch) begin
      shadow_ok_q    <= 1'b1;
      shadow_index_q <= rd_index;
      shadow_q       <= count[rd_index][COUNTER_W-1:HALF_W];
    end
  end

  // Read one half
  assign rd_mapped = PRESENT[rd_index];

  always_comb begin
    if (!rd_hi) begin
      rd_data = count[rd_index][HALF_W-1:0];
    end else if (shadow_ok_q && (shadow_index_q == rd_index)) begin
      rd_data = shadow_q;
    end else begin
      rd_data = count[rd_index][COUNTER_W-1:HALF_W];
    end
  end

endmodule
