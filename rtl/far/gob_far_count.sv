// Far bucket counts and nearest search

module gob_far_count
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Initialization walk
    input logic              walk,
    input logic [BOOK_W-1:0] walk_row,

    // Main insert or delete and engine zero of the slot in S12
    input logic                 main_valid,
    input logic                 main_up,
    input logic [   BOOK_W-1:0] main_book,
    input logic                 main_side,
    input logic [FAR_BKT_W-1:0] main_bucket,
    input logic                 zero_valid,
    input logic [   BOOK_W-1:0] zero_book,

    // Engine inserts and deletes that changed a level
    input  logic                 change_valid,
    input  logic [          1:0] change_port,
    input  logic [   BOOK_W-1:0] change_book,
    input  logic                 change_side,
    input  logic [FAR_BKT_W-1:0] change_bucket,
    input  logic                 change_up,
    input  logic [FAR_PORTS-1:0] near_wait,
    input  logic [FAR_PORTS-1:0] port_idle,
    output logic                 flush_room,

    // Nearest search, granted only when near_ok
    output logic [FAR_PORTS-1:0] near_ok,
    input  logic                 near_valid,
    input  logic [   BOOK_W-1:0] near_book,
    input  logic                 near_side,
    input  logic [FAR_BKT_W-1:0] near_bucket,
    input  logic                 near_high,
    output logic                 near_found,
    output logic [FAR_BKT_W-1:0] near_result,
    output logic [FAR_CNT_W-1:0] near_count
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned GROUPS = FAR_BUCKETS / 16;
  localparam int unsigned COUNT_ROW_W = FAR_BUCKETS * FAR_CNT_W;
  localparam int unsigned PTR_W = $clog2(FLUSH_DEPTH);

  typedef enum logic [1:0] {
    CNT_NONE,
    CNT_UPDATE,
    CNT_ZERO,
    CNT_NEAREST
  } cnt_kind_e;

  // One operation of the count pipeline
  typedef struct packed {
    cnt_kind_e              kind;
    logic [BOOK_W-1:0]      book;
    logic                   side;
    logic [FAR_BKT_W-1:0]   bucket;
    logic [FAR_DELTA_W-1:0] delta;
    logic                   high;
  } cnt_op_t;

  // One count written, for the forwarding
  typedef struct packed {
    logic                 valid;
    logic                 zero;
    logic [BOOK_W-1:0]    book;
    logic                 side;
    logic [FAR_BKT_W-1:0] bucket;
    logic [FAR_CNT_W-1:0] value;
  } cnt_write_t;

  gob_far_delta_t                   delta_q    [  FAR_PORTS];
  gob_far_delta_t                   fifo       [FLUSH_DEPTH];
  logic           [      PTR_W-1:0] fifo_rd;
  logic           [      PTR_W-1:0] fifo_wr;
  logic           [FLUSH_CNT_W-1:0] fifo_count;
  logic                             fifo_push;
  gob_far_delta_t                   fifo_in;
  logic                             fifo_pop;
  logic                             same_key;
  gob_far_delta_t                   held;
  logic           [  FAR_PORTS-1:0] flush;
  logic                             chosen;

  cnt_op_t                          op_c0;
  cnt_op_t                          op_c1;
  cnt_op_t                          op_c2;
  cnt_write_t                       hist1;
  cnt_write_t                       hist2;
  cnt_write_t                       write_c2;
  cnt_write_t                       write_c3;

  logic           [COUNT_ROW_W-1:0] ram_rdata  [      SIDES];
  logic           [COUNT_ROW_W-1:0] row_c2;
  logic           [  FAR_CNT_W-1:0] old_count;
  logic           [  FAR_DELTA_W:0] total;
  logic           [  FAR_CNT_W-1:0] new_count;
  logic           [COUNT_ROW_W-1:0] row_fwd;
  logic           [FAR_BUCKETS-1:0] nonzero;
  logic                             near_c3;
  logic                             high_c3;
  logic           [COUNT_ROW_W-1:0] row_c3;
  logic           [FAR_BUCKETS-1:0] nonzero_c3;
  logic           [     GROUPS-1:0] summary;
  logic           [     GROUPS-1:0] summary_c3;

  logic           [      SIDES-1:0] ram_re;
  logic           [      SIDES-1:0] ram_we;
  logic           [     BOOK_W-1:0] ram_waddr;
  logic           [COUNT_ROW_W-1:0] ram_wdata;
  logic           [FAR_BUCKETS-1:0] ram_wmask;

  // Read the row of the side in C0
  assign ram_re = {op_c0.side, !op_c0.side} & {2{op_c0.kind == CNT_UPDATE
                                              || op_c0.kind == CNT_NEAREST}};

  // Merge engine changes of one bucket, flush on a new bucket
  always_comb begin
    same_key = 1'b0;
    held     = '0;
    for (int unsigned port = 0; port < FAR_PORTS; port++) begin
      if (change_port == 2'(port)) begin
        held = delta_q[port];
        same_key = delta_q[port].valid && delta_q[port].book == change_book
                && delta_q[port].side == change_side && delta_q[port].bucket == change_bucket;
      end
    end
  end

  always_comb begin
    fifo_push = 1'b0;
    fifo_in   = '0;
    flush     = '0;
    chosen    = 1'b0;
    if (change_valid && !same_key && held.valid) begin
      fifo_push = 1'b1;
      fifo_in   = held;
    end else begin
      for (int unsigned port = 0; port < FAR_PORTS; port++) begin
        if (delta_q[port].valid && (near_wait[port] || port_idle[port])
            && !(change_valid && change_port == 2'(port)) && !chosen) begin
          flush[port] = 1'b1;
          chosen      = 1'b1;
        end
      end
      for (int unsigned port = 0; port < FAR_PORTS; port++) begin
        if (flush[port]) begin
          fifo_push = 1'b1;
          fifo_in   = delta_q[port];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < FAR_PORTS; port++) begin
        delta_q[port].valid <= 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < FAR_PORTS; port++) begin
        if (change_valid && change_port == 2'(port)) begin
          delta_q[port].valid  <= 1'b1;
          delta_q[port].book   <= change_book;
          delta_q[port].side   <= change_side;
          delta_q[port].bucket <= change_bucket;
          if (same_key) begin
            delta_q[port].delta <= change_up ? delta_q[port].delta + 1'b1
                                             : delta_q[port].delta - 1'b1;
          end else begin
            delta_q[port].delta <= change_up ? FAR_DELTA_W'(1) : '1;
          end
        end else if (flush[port]) begin
          delta_q[port].valid <= 1'b0;
        end
      end
    end
  end

  // Queue the flushed deltas for free cycles of the pipeline
  assign fifo_pop = fifo_count != '0 && !main_valid && !zero_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_rd    <= '0;
      fifo_wr    <= '0;
      fifo_count <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr <= fifo_wr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd + 1'b1;
      end
      fifo_count <= fifo_count + FLUSH_CNT_W'(fifo_push) - FLUSH_CNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo[fifo_wr] <= fifo_in;
    end
  end

  assign flush_room = 32'(fifo_count) + 4 < FLUSH_DEPTH;

  // Nearest only with nothing of its port left to count
  always_comb begin
    for (int unsigned port = 0; port < FAR_PORTS; port++) begin
      near_ok[port] = !delta_q[port].valid && fifo_count == '0 && !main_valid && !zero_valid;
    end
  end

  // Pick the operation of C0: main and zero, then flushes, then the nearest search
  always_comb begin
    op_c0 = '0;
    if (main_valid) begin
      op_c0.kind   = CNT_UPDATE;
      op_c0.book   = main_book;
      op_c0.side   = main_side;
      op_c0.bucket = main_bucket;
      op_c0.delta  = main_up ? FAR_DELTA_W'(1) : '1;
    end else if (zero_valid) begin
      op_c0.kind = CNT_ZERO;
      op_c0.book = zero_book;
    end else if (fifo_pop) begin
      op_c0.kind   = CNT_UPDATE;
      op_c0.book   = fifo[fifo_rd].book;
      op_c0.side   = fifo[fifo_rd].side;
      op_c0.bucket = fifo[fifo_rd].bucket;
      op_c0.delta  = fifo[fifo_rd].delta;
    end else if (near_valid) begin
      op_c0.kind   = CNT_NEAREST;
      op_c0.book   = near_book;
      op_c0.side   = near_side;
      op_c0.bucket = near_bucket;
      op_c0.high   = near_high;
    end
  end

  always_ff @(posedge clk) begin
    op_c1 <= op_c0;
    op_c2 <= op_c1;
    if (!rst_n) begin
      op_c1.kind <= CNT_NONE;
      op_c2.kind <= CNT_NONE;
    end
  end

  // Bring the row up to date with the three writes since its read, the newest last
  assign row_c2 = ram_rdata[op_c2.side];

  always_comb begin
    cnt_write_t newer[3];
    newer[0] = hist2;
    newer[1] = hist1;
    newer[2] = write_c3;
    row_fwd  = row_c2;
    for (int unsigned age = 0; age < 3; age++) begin
      for (int unsigned bucket = 0; bucket < FAR_BUCKETS; bucket++) begin
        if (newer[age].valid && newer[age].book == op_c2.book
            && (newer[age].zero || (newer[age].side == op_c2.side
                                    && newer[age].bucket == FAR_BKT_W'(bucket)))) begin
          row_fwd[bucket*FAR_CNT_W+:FAR_CNT_W] = newer[age].zero ? '0 : newer[age].value;
        end
      end
    end
  end

  // Add the delta, held between zero and full
  assign old_count = row_fwd[op_c2.bucket*FAR_CNT_W+:FAR_CNT_W];
  assign total = {{(FAR_DELTA_W + 1 - FAR_CNT_W) {1'b0}}, old_count}
             + {op_c2.delta[FAR_DELTA_W-1], op_c2.delta};

  always_comb begin
    if (total[FAR_DELTA_W]) begin
      new_count = '0;
    end else if (total[FAR_DELTA_W-1:FAR_CNT_W] != '0) begin
      new_count = '1;
    end else begin
      new_count = total[FAR_CNT_W-1:0];
    end
  end

  // Compute the count in C2 and write it in C3, both sides for a zero, every row in the walk
  // The write is registered because its value fans out to every bucket of the row.
  always_comb begin
    write_c2        = '0;
    write_c2.valid  = op_c2.kind == CNT_UPDATE || op_c2.kind == CNT_ZERO;
    write_c2.zero   = op_c2.kind == CNT_ZERO;
    write_c2.book   = op_c2.book;
    write_c2.side   = op_c2.side;
    write_c2.bucket = op_c2.bucket;
    write_c2.value  = new_count;
  end

  always_ff @(posedge clk) begin
    write_c3 <= write_c2;
    hist1    <= write_c3;
    hist2    <= hist1;
    if (!rst_n) begin
      write_c3.valid <= 1'b0;
      hist1.valid    <= 1'b0;
      hist2.valid    <= 1'b0;
    end
  end

  always_comb begin
    ram_we    = '0;
    ram_waddr = write_c3.book;
    ram_wdata = {FAR_BUCKETS{write_c3.value}};
    ram_wmask = '0;
    if (walk) begin
      ram_we    = '1;
      ram_waddr = walk_row;
      ram_wdata = '0;
      ram_wmask = '1;
    end else if (write_c3.valid && write_c3.zero) begin
      ram_we    = '1;
      ram_wdata = '0;
      ram_wmask = '1;
    end else if (write_c3.valid) begin
      ram_we[write_c3.side]      = 1'b1;
      ram_wmask[write_c3.bucket] = 1'b1;
    end
  end

  // Mark the buckets at or beyond the start in the search direction
  always_comb begin
    for (int unsigned bucket = 0; bucket < FAR_BUCKETS; bucket++) begin
      nonzero[bucket] = row_fwd[bucket*FAR_CNT_W+:FAR_CNT_W] != '0
                     && (op_c2.high ? FAR_BKT_W'(bucket) >= op_c2.bucket
                                    : FAR_BKT_W'(bucket) <= op_c2.bucket);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_c3 <= 1'b0;
    end else begin
      near_c3 <= op_c2.kind == CNT_NEAREST;
    end
  end

  // Mark the groups of 16 in C2, where the row has time left
  always_comb begin
    for (int unsigned index = 0; index < GROUPS; index++) begin
      summary[index] = |nonzero[index*16+:16];
    end
  end

  always_ff @(posedge clk) begin
    high_c3    <= op_c2.high;
    row_c3     <= row_fwd;
    nonzero_c3 <= nonzero;
    summary_c3 <= summary;
  end

  // Two-level search, the group of 16 buckets and then the bucket in it. Both directions are
  // searched at once and the direction picks only the result, because a direction bit that
  // steers every step of the encoders is the slowest start of the far response.
  always_comb begin
    logic [ 3:0] group_low;
    logic [ 3:0] group_high;
    logic [ 3:0] lane_low;
    logic [ 3:0] lane_high;
    logic [15:0] members_low;
    logic [15:0] members_high;

    // Find the lowest and the highest group in use
    group_low  = '0;
    group_high = '0;
    for (int unsigned index = GROUPS; index > 0; index--) begin
      if (summary_c3[index-1]) begin
        group_low = 4'(index - 1);
      end
    end
    for (int unsigned index = 0; index < GROUPS; index++) begin
      if (summary_c3[index]) begin
        group_high = 4'(index);
      end
    end

    // Find the lowest bucket of the low group and the highest of the high group
    members_low  = nonzero_c3[32'(group_low)*16+:16];
    members_high = nonzero_c3[32'(group_high)*16+:16];
    lane_low     = '0;
    lane_high    = '0;
    for (int unsigned index = 16; index > 0; index--) begin
      if (members_low[index-1]) begin
        lane_low = 4'(index - 1);
      end
    end
    for (int unsigned index = 0; index < 16; index++) begin
      if (members_high[index]) begin
        lane_high = 4'(index);
      end
    end

    near_found  = near_c3 && |summary_c3;
    near_result = high_c3 ? {group_low, lane_low} : {group_high, lane_high};
    near_count  = row_c3[near_result*FAR_CNT_W+:FAR_CNT_W];
  end

  // One count row per book and one store per side, second read ports left open
  for (genvar side = 0; side < SIDES; side++) begin : g_store
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(NUM_BOOKS),
        .WIDTH(COUNT_ROW_W),
        .LANES(FAR_BUCKETS)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (ram_re[side]),
        .raddr (op_c0.book),
        .rdata (ram_rdata[side]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (),
        .rdata2(),
        .we    (ram_we[side]),
        .waddr (ram_waddr),
        .wdata (ram_wdata),
        .wmask (ram_wmask)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
