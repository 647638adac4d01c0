// Far requests in flight of one engine port

module gob_rc_inflight
  import gob_recenter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request loaded, granted and answered
    input logic load,
    input logic gnt,
    input logic rsp,

    // Request held for the port, its tag slot and the oldest tag to answer
    output logic             valid,
    output logic [TAG_W-1:0] wptr,
    output logic [TAG_W-1:0] rptr,
    output logic             room,
    output logic             drained
);

  localparam int unsigned TAG_CNT_W = TAG_W + 1;

  logic [TAG_CNT_W-1:0] outstanding;

  // Hold the request until granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
    end else if (load) begin
      valid <= 1'b1;
    end else if (gnt) begin
      valid <= 1'b0;
    end
  end

  // Count requests in flight in grant order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr        <= '0;
      rptr        <= '0;
      outstanding <= '0;
    end else begin
      if (valid && gnt) begin
        wptr <= wptr + 1'b1;
      end
      if (rsp) begin
        rptr <= rptr + 1'b1;
      end
      outstanding <= outstanding + TAG_CNT_W'(valid && gnt) - TAG_CNT_W'(rsp);
    end
  end

  // Leave room for the request held, and report a port with nothing left
  assign room    = (outstanding + TAG_CNT_W'(valid)) < TAG_CNT_W'(TAGS);
  assign drained = outstanding == '0 && !valid;

endmodule
