// Book-side FIFO

module gob_rc_side_fifo
  import gob_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    // Entry in, at most one per book side, which bounds the FIFO at its depth
    input logic             write,
    input logic [WIDTH-1:0] wdata,

    // Oldest entry, fetched while the reader's head register is empty
    input  logic              head_full,
    output logic              fetched,
    output logic [ WIDTH-1:0] rdata,
    output logic [BOOK_W+1:0] stored,
    output logic              idle
);

  localparam int unsigned KEYS = 2 * NUM_BOOKS;
  localparam int unsigned KEY_W = BOOK_W + 1;
  localparam int unsigned FILL_W = KEY_W + 1;

  logic [KEY_W-1:0] wptr;
  logic [KEY_W-1:0] rptr;
  logic             re;
  logic [      1:0] reading;

  /* verilator lint_off PINCONNECTEMPTY */
  gob_ram_1r1w #(
      .DEPTH(KEYS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (re),
      .raddr (rptr),
      .rdata (rdata),
      .re2   (1'b0),
      .raddr2('0),
      .gnt2  (),
      .rdata2(),
      .we    (write),
      .waddr (wptr),
      .wdata (wdata),
      .wmask (1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Prefetch the oldest entry when the head is empty and no read is on its way
  assign re = stored != '0 && !head_full && reading == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr    <= '0;
      rptr    <= '0;
      stored  <= '0;
      reading <= '0;
    end else begin
      if (write) begin
        wptr <= wptr + 1'b1;
      end
      if (re) begin
        rptr <= rptr + 1'b1;
      end
      stored  <= stored + FILL_W'(write) - FILL_W'(re);
      reading <= {reading[0], re};
    end
  end

  assign fetched = reading[1];
  assign idle    = stored == '0 && reading == '0;

endmodule
