// Far store checks

module gob_far_chk
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      init_done,
    input logic                                      far_rd,
    input logic                                      far_wr,
    input logic                                      far_full,
    input logic                                      far_hit,
    input gob_level_t                                far_value,
    input logic                                      read_s10,
    input logic           [           FAR_SLOTS-1:0] main_match,
    input logic                                      read_s11,
    input logic                                      main_valid,
    input logic           [            FAR_WAYS-1:0] main_mask,
    input logic                                      plan_valid,
    input logic           [          FAR_BANK_W-1:0] plan_bank,
    input far_row_t                                  plan_row,
    input logic           [            FAR_WAYS-1:0] plan_mask,
    input logic           [          FAR_BANK_W-1:0] main_bank,
    input far_row_t                                  main_row,
    input gob_far_write_t                            pending       [FAR_BANKS][WBUF_DEPTH],
    input logic                                      claim_valid,
    input logic           [          FAR_BANK_W-1:0] claim_bank,
    input far_row_t                                  claim_row,
    input logic           [            FAR_WAYS-1:0] claim_mask,
    input logic           [           FAR_BANKS-1:0] buf_push,
    input logic           [           FAR_BANKS-1:0] buf_pop,
    input logic           [FAR_BANKS*WBUF_CNT_W-1:0] occupancy,
    input logic           [           FAR_PORTS-1:0] req,
    input logic           [           FAR_PORTS-1:0] gnt,
    input logic           [           FAR_PORTS-1:0] rsp_valid,
    input logic           [           FAR_PORTS-1:0] rsp_found,
    input logic           [ FAR_PORTS*FAR_CNT_W-1:0] rsp_count,
    input logic           [ FAR_PORTS*FAR_REQ_W-1:0] request,
    input logic                                      count_update,
    input logic                                      count_negative,
    input logic           [         FLUSH_CNT_W-1:0] flush_count
);

  localparam int unsigned REQ_W = FAR_REQ_W;

  logic main_over_pending;

  // Main write onto a way that a buffered write still holds
  always_comb begin
    main_over_pending = 1'b0;
    for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
      if (main_valid && pending[main_bank][index].valid && pending[main_bank][index].row == main_row
          && (pending[main_bank][index].mask & main_mask) != '0) begin
        main_over_pending = 1'b1;
      end
    end
  end

  // End the walk once and keep every port quiet during it
  a_init_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !far_rd && gnt == '0);

  // Write only a level that was read, and drop only a level being written
  a_write_was_read :
  assert property (@(posedge clk) disable iff (!rst_n) far_wr |-> read_s11);

  a_full_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) far_full |-> far_wr);

  // Return a stored level as a hit, and zero otherwise
  a_hit_has_level :
  assert property (@(posedge clk) disable iff (!rst_n) far_hit |-> far_value.count != '0);

  a_miss_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !far_hit |-> far_value == '0);

  // Hold a level in one slot at most, as the main path takes its value by an AND-OR
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) read_s10 |-> $onehot0(main_match));

  a_main_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) main_valid |-> $onehot(main_mask));

  // Never let an engine write the slot the main slot in S11 claimed
  a_claims_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_valid && plan_valid && claim_bank == plan_bank && claim_row == plan_row
    |-> (claim_mask & plan_mask) == '0);

  // Never let a buffered write land on a level the main slot wrote after it
  a_main_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !main_over_pending);

  // Bank buffers and the count flush queue never overflow
  for (genvar bank = 0; bank < FAR_BANKS; bank++) begin : g_buffer
    a_buffer_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_push[bank] && !buf_pop[bank] |-> 32'(occupancy[bank*WBUF_CNT_W+:WBUF_CNT_W])
                                           < WBUF_DEPTH);

    a_buffer_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_pop[bank] |-> occupancy[bank*WBUF_CNT_W+:WBUF_CNT_W] != '0);
  end

  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flush_count) <= FLUSH_DEPTH);

  // Engine handshake: one grant a cycle, requests held until granted, every grant answered
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  for (genvar port = 0; port < FAR_PORTS; port++) begin : g_port
    a_gnt_asked :
    assert property (@(posedge clk) disable iff (!rst_n) gnt[port] |-> req[port]);

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      req[port] && !gnt[port] |=> req[port] && $stable(
        request[port*REQ_W+:REQ_W]
    ));

    // Count the operations granted and not yet answered
    logic [3:0] outstanding;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding <= '0;
      end else begin
        outstanding <= outstanding + 4'(gnt[port]) - 4'(rsp_valid[port]);
      end
    end

    a_rsp_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[port] |-> outstanding != '0 || gnt[port]);

    a_rsp_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding != '0 |-> ##[0:63] rsp_valid[port]);

    // Find only a bucket that holds levels
    a_found_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid[port] && rsp_found[port] |-> rsp_count[port*FAR_CNT_W+:FAR_CNT_W] != '0);
  end

  // Counts never fall below zero
  a_count_positive :
  assert property (@(posedge clk) disable iff (!rst_n) count_update |-> !count_negative);

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, far_rd, far_wr, far_full, gnt, rsp_valid, buf_push, buf_pop}
  ));

endmodule
