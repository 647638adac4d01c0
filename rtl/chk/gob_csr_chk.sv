// Control bus and exception queue checks

module gob_csr_chk
  import gob_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(EXCQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                 awvalid,
    input logic                 awready,
    input logic [  AXIL_AW-1:0] awaddr,
    input logic                 wvalid,
    input logic                 wready,
    input logic [  AXIL_DW-1:0] wdata,
    input logic [AXIL_DW/8-1:0] wstrb,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic [  AXIL_AW-1:0] araddr,
    input logic                 rvalid,
    input logic                 rready,
    input logic [  AXIL_DW-1:0] rdata,
    input logic [          1:0] rresp,

    input logic                          dir_req,
    input logic                          dir_we,
    input logic           [LOCATE_W-1:0] dir_locate,
    input gob_dir_entry_t                dir_wdata,
    input logic                          dir_ack,
    input logic                          base_req,
    input logic                          base_we,
    input logic           [  BOOK_W-1:0] base_book,
    input logic           [ PRICE_W-1:0] base_wdata,
    input logic                          base_ack,
    input logic                          ctl_req,
    input logic                          ctl_mark_stale,
    input logic           [  BOOK_W-1:0] ctl_book,
    input logic                          ctl_ack,

    input logic [COUNT_W-1:0] excq_count,
    input logic [        1:0] excq_drop,
    input logic               irq,

    input logic cnt_clear,
    input logic book_walking,
    input logic init_done_all,
    input logic head_re,
    input logic dir_done,
    input logic dir_refused,
    input logic dir_stale_req,
    input logic overflow_s12,
    input logic far_full_s12
);

  logic dir_written_q;

  // Note each directory write of the transaction in progress
  always_ff @(posedge clk) begin
    if (!rst_n || dir_done) begin
      dir_written_q <= 1'b0;
    end else if (dir_req && dir_we && dir_ack) begin
      dir_written_q <= 1'b1;
    end
  end

  // Leave the directory unwritten by a refused write
  a_refused_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) dir_done && dir_refused |-> !dir_written_q);

  // Mark a book stale before its new locate resolves
  a_stale_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) dir_stale_req |-> !(dir_req && dir_we));

  // Clear the per-book counters only between walks
  a_clear_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |-> !book_walking);

  // Clear counters and read the queue head only after the initialization walk
  a_clear_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_clear |-> init_done_all);

  a_head_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) head_re |-> init_done_all);

  // Queue one late exception a slot
  a_one_late_reason :
  assert property (@(posedge clk) disable iff (!rst_n) !(overflow_s12 && far_full_s12));

  // Accept nothing in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready);

  // Hold requests from the bus master stable until taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // Hold responses stable until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));

  // Answer with OKAY or SLVERR only
  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp inside {2'b00, 2'b10});

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp inside {2'b00, 2'b10});

  a_bus_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid, irq}
  ));

  // Hold unit requests stable until acknowledged, then drop them
  a_dir_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) dir_req && !dir_ack |=> dir_req && $stable(
      {dir_we, dir_locate, dir_wdata}
  ));

  a_dir_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ack |=> !dir_req);

  a_base_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    base_req && !base_ack |=> base_req && $stable(
      {base_we, base_book, base_wdata}
  ));

  a_base_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) base_ack |=> !base_req);

  a_ctl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_req && !ctl_ack |=> ctl_req && $stable(
      {ctl_mark_stale, ctl_book}
  ));

  a_ctl_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ack |=> !ctl_req);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({dir_req, base_req, ctl_req}));

  // Keep the queue within its depth, two entries a cycle at most
  a_excq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(excq_count) <= EXCQ_DEPTH);

  a_excq_step :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(excq_count) <= 32'($past(
      excq_count
  )) + 2);

  a_excq_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    excq_drop != '0 |-> 32'(excq_count) + 1 >= EXCQ_DEPTH);

endmodule
