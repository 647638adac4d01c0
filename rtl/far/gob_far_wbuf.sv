// Far write buffer of one bank

module gob_far_wbuf
  import gob_far_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            push,
    input  gob_far_write_t                  push_write,
    input  logic                            pop,
    output gob_far_write_t                  head,
    output gob_far_write_t                  entries   [WBUF_DEPTH],
    output logic           [WBUF_CNT_W-1:0] occupancy
);

  localparam int unsigned PTR_W = $clog2(WBUF_DEPTH);

  gob_far_write_t             store     [WBUF_DEPTH];
  logic           [PTR_W-1:0] read_ptr;
  logic           [PTR_W-1:0] write_ptr;

  // Keep the writes in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      occupancy <= '0;
      for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
        store[index].valid <= 1'b0;
      end
    end else begin
      if (push) begin
        store[write_ptr] <= push_write;
        write_ptr        <= write_ptr + 1'b1;
      end
      if (pop) begin
        store[read_ptr].valid <= 1'b0;
        read_ptr              <= read_ptr + 1'b1;
      end
      occupancy <= occupancy + WBUF_CNT_W'(push) - WBUF_CNT_W'(pop);
    end
  end

  // Head and every waiting write for the claim checks, oldest first
  assign head = store[read_ptr];

  always_comb begin
    for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
      entries[index] = store[read_ptr+PTR_W'(index)];
    end
  end

endmodule
