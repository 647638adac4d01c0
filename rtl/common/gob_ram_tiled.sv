// RAM tiled from 128x64 register-file macros

module gob_ram_tiled #(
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

  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_AW = 7;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TR_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;

  // Banked second port: a sub-bank spans whole tile rows, so the two reads use different tiles
  localparam bit BANKED = READ2 && (SUBBANKS > 1) && (DEPTH / SUBBANKS >= TILE_DEPTH);
  localparam bit DUPLICATE = READ2 && !BANKED;

  logic [PAD_W-1:0] wdata_pad;
  logic [PAD_W-1:0] wbits_pad;
  logic [ TR_W-1:0] rtile;
  logic [ TR_W-1:0] rtile2;
  logic [ TR_W-1:0] wtile;
  logic [ TR_W-1:0] rtile_q;
  logic [ TR_W-1:0] rtile2_q;
  logic             gnt2_int;

  assign gnt2_int = gob_pkg::ram_read2_grant(READ2, SUBBANKS, AW, re, 32'(raddr), re2, 32'(raddr2));
  assign gnt2 = gnt2_int;

  // Tile selects
  if (TILE_ROWS > 1) begin : g_tile_sel
    assign rtile  = TR_W'(raddr >> TILE_AW);
    assign rtile2 = TR_W'(raddr2 >> TILE_AW);
    assign wtile  = TR_W'(waddr >> TILE_AW);
  end else begin : g_one_tile
    assign rtile  = '0;
    assign rtile2 = '0;
    assign wtile  = '0;
  end

  // Write data and bit mask, padded to whole tiles
  always_comb begin
    wdata_pad = '0;
    wbits_pad = '0;
    wdata_pad[WIDTH-1:0] = wdata;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      wbits_pad[lane*LANE_W+:LANE_W] = {LANE_W{wmask[lane]}};
    end
  end

  // Tile of each read, for the output mux
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rtile_q  <= '0;
      rtile2_q <= '0;
    end else begin
      rtile_q  <= rtile;
      rtile2_q <= rtile2;
    end
  end

  logic [PAD_W-1:0] tile_out [TILE_ROWS];
  logic [PAD_W-1:0] tile_out2[TILE_ROWS];

  for (genvar trow = 0; trow < TILE_ROWS; trow++) begin : g_row
    logic               main_hit;
    logic               second_hit;
    logic               tile_ren;
    logic [TILE_AW-1:0] tile_raddr;
    logic               tile_wen;

    assign main_hit   = re && (rtile == TR_W'(unsigned'(trow)));
    assign second_hit = BANKED && gnt2_int && (rtile2 == TR_W'(unsigned'(trow)));
    assign tile_ren   = main_hit || second_hit;

    // Take the read address straight to the tiles unless a second port shares them, because a
    // gate here would drive every column of the row and sit on the unit's address path
    assign tile_raddr = (BANKED && !main_hit) ? TILE_AW'(raddr2) : TILE_AW'(raddr);

    assign tile_wen   = we && (wtile == TR_W'(unsigned'(trow)));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (tile_ren),
          .raddr_in (tile_raddr),
          .rdata_out(tile_out[trow][col*TILE_WIDTH+:TILE_WIDTH]),
          .wen_in   (tile_wen),
          .waddr_in (TILE_AW'(waddr)),
          .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in (wbits_pad[col*TILE_WIDTH+:TILE_WIDTH])
      );
    end

    // Duplicate array for an unbanked second port
    if (DUPLICATE) begin : g_dup
      for (genvar col = 0; col < COLS; col++) begin : g_col2
        fakeregfile_128x64 u_tile2 (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (gnt2_int && (rtile2 == TR_W'(unsigned'(trow)))),
            .raddr_in (TILE_AW'(raddr2)),
            .rdata_out(tile_out2[trow][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (tile_wen),
            .waddr_in (TILE_AW'(waddr)),
            .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wbits_pad[col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end else begin : g_shared
      assign tile_out2[trow] = tile_out[trow];
    end
  end

  // Output mux and register, the second cycle of latency
  always_ff @(posedge clk) begin
    rdata <= tile_out[rtile_q][WIDTH-1:0];
  end

  if (READ2) begin : g_read2_out
    always_ff @(posedge clk) begin
      rdata2 <= tile_out2[rtile2_q][WIDTH-1:0];
    end
  end else begin : g_no_read2_out
    assign rdata2 = '0;
  end

endmodule
