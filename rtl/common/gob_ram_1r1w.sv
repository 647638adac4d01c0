// Two-cycle 1R1W RAM with optional mask and second read port

module gob_ram_1r1w #(
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned LANES    = 1,
    parameter  bit          READ2    = 1'b0,
    parameter  int unsigned SUBBANKS = 1,
    localparam int unsigned AW       = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1,
    localparam int unsigned LANE_W   = WIDTH / LANES
) (
    input logic clk,
    input logic rst_n,

    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,

    input  logic             re2,
    input  logic [   AW-1:0] raddr2,
    output logic             gnt2,
    output logic [WIDTH-1:0] rdata2,

    input logic             we,
    input logic [   AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [LANES-1:0] wmask
);

`ifdef GOB_ASAP7
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Arrays over 4,096 bits become macro tiles in the ASAP7 build
  if (USE_MACROS) begin : g_macro
    gob_ram_tiled #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .LANES   (LANES),
        .READ2   (READ2),
        .SUBBANKS(SUBBANKS)
    ) u_tiled (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (re),
        .raddr (raddr),
        .rdata (rdata),
        .re2   (re2),
        .raddr2(raddr2),
        .gnt2  (gnt2),
        .rdata2(rdata2),
        .we    (we),
        .waddr (waddr),
        .wdata (wdata),
        .wmask (wmask)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_stage;

    assign gnt2 = gob_pkg::ram_read2_grant(READ2, SUBBANKS, AW, re, 32'(raddr), re2, 32'(raddr2));

    // Write with lane mask; reads in the same cycle see the old word
    always_ff @(posedge clk) begin
      if (we) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (wmask[lane]) begin
            mem[waddr][lane*LANE_W+:LANE_W] <= wdata[lane*LANE_W+:LANE_W];
          end
        end
      end
    end

    // Main read, two-cycle latency
    always_ff @(posedge clk) begin
      if (re) begin
        rd_stage <= mem[raddr];
      end
      rdata <= rd_stage;
    end

    // Second read
    if (READ2) begin : g_read2
      logic [WIDTH-1:0] rd2_stage;

      always_ff @(posedge clk) begin
        if (gnt2) begin
          rd2_stage <= mem[raddr2];
        end
        rdata2 <= rd2_stage;
      end
    end else begin : g_no_read2_data
      assign rdata2 = '0;
    end
  end

endmodule
