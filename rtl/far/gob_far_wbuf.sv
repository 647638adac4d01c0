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

  gob_far_write_t                  store[WBUF_DEPTH];
  logic           [WBUF_CNT_W-1:0] tail;

  // Keep the writes in arrival order, the oldest in entry 0
  // The entries shift down on a pop, so the claim checks read them without a rotation.
  assign tail = occupancy - WBUF_CNT_W'(pop);

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int unsigned index = 0; index + 1 < WBUF_DEPTH; index++) begin
        store[index] <= store[index+1];
      end
      store[WBUF_DEPTH-1].valid <= 1'b0;
    end
    for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
      if (push && WBUF_CNT_W'(index) == tail) begin
        store[index] <= push_write;
      end
    end
    occupancy <= occupancy + WBUF_CNT_W'(push) - WBUF_CNT_W'(pop);
    if (!rst_n) begin
      occupancy <= '0;
      for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
        store[index].valid <= 1'b0;
      end
    end
  end

  assign head    = store[0];
  assign entries = store;

endmodule
