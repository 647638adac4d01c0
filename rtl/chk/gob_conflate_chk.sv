// Conflation and output checks

module gob_conflate_chk
  import gob_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 5,
    localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [511:0] m_axis_tdata,
    input logic         m_axis_tlast,

    input logic                                    change,
    input logic [            1:0]                  merge_side,
    input logic [            1:0]                  sides_held,
    input logic [            1:0][QUEUE_DEPTH-1:0] queue_patch_side,
    input logic [            2:0][            1:0] fetch_hit,
    input logic                                    go_direct,
    input logic                                    push,
    input logic                                    pop,
    input logic [            1:0]                  pop_sides,
    input logic                                    head_valid,
    input logic [            1:0]                  head_flags,
    input logic                                    head_marked,
    input logic [            1:0]                  marked_sides,
    input logic                                    fifo_empty,
    input logic [            2:1]                  fetch_valid,
    input logic [QUEUE_CNT_W-1:0]                  queue_count,
    input logic [           15:0]                  fifo_stored,
    input logic [            2:1]                  fifo_read_pending,
    input logic [            1:0]                  fifo_head_count,

    input logic                      gap_set,
    input logic [NUM_BOOKS-1:0][1:0] gap_pending,
    input logic                      dequeue,
    input logic                      out_gap,
    input logic [     BOOK_W:0]      out_key,

    input logic upd_sent
);

  localparam int unsigned SIDES = 2 * NUM_BOOKS;

  // Only some fields of the beat are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  gob_update_t             beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     31:0] handshakes;
  int unsigned             fifo_level;
  logic                    taken;
  logic                    gap_since_format;
  logic        [SIDES-1:0] pending;
  logic        [SIDES-1:0] pending_q;
  logic        [ BOOK_W:0] out_key_q;
  logic        [SIDES-1:0] gap_fell;
  logic        [SIDES-1:0] gap_rose;
  logic        [SIDES-1:0] taken_side;

  assign beat = gob_update_t'(m_axis_tdata);
  assign fifo_level = 32'(fifo_stored) + 32'(fifo_read_pending[1]) + 32'(fifo_read_pending[2])
                    + 32'(fifo_head_count);

  assign taken = m_axis_tvalid && m_axis_tready;

  // Gaps found from the format of the update at the output until now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_since_format <= 1'b0;
    end else if (gap_set) begin
      gap_since_format <= 1'b1;
    end else if (dequeue) begin
      gap_since_format <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    pending_q <= pending;
    out_key_q <= out_key;
  end

  assign pending    = SIDES'(gap_pending);
  assign gap_fell   = pending_q & ~pending;
  assign gap_rose   = pending & ~pending_q;
  assign taken_side = SIDES'(1'b1) << out_key_q;

  // Count handshakes for the message sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshakes <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      handshakes <= handshakes + 32'd1;
    end
  end

  // AXI4-Stream master rules
  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ));

  a_tdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(m_axis_tdata));

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast);

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);

  // One sent pulse a handshake, a cycle later
  a_upd_sent :
  assert property (@(posedge clk) disable iff (!rst_n) upd_sent == $past(
      m_axis_tvalid && m_axis_tready
  ));

  // Beat contents
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> beat.reserved == '0);

  a_book_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> 32'(beat.book) < NUM_BOOKS);

  a_msg_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> beat.msg_seq == handshakes);

  // Pending gaps: a gap flags every side, and a flag falls only when an update of its side that
  // carried it is taken with no gap found since that update was formatted
  a_gap_flags_all :
  assert property (@(posedge clk) disable iff (!rst_n) gap_set |=> (&pending));

  a_gap_rises_on_gap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (gap_rose != '0) |-> $past(
      gap_set
  ));

  a_gap_falls_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (gap_fell != '0) |-> $past(
      taken && out_gap && !gap_since_format && !gap_set
  ) && ((gap_fell & ~taken_side) == '0));

  a_gap_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && out_gap && !gap_since_format && !gap_set |=> !pending[out_key_q]);

  a_gap_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && (gap_since_format || gap_set) |=> pending[out_key_q]);

  a_gap_bit_is_flag :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> (beat.gap == out_gap));

  c_gap_kept_at_take :
  cover property (@(posedge clk) disable iff (!rst_n) taken && out_gap && gap_since_format);

  c_gap_set_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    taken && out_gap && !gap_since_format && gap_set);

  // Direct path only behind an empty FIFO and no fetch in flight
  a_direct_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    go_direct |-> fifo_empty && fetch_valid == '0 && !pop);

  a_direct_or_queued :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> change && !go_direct);

  // A side has at most one beat on its way out, and it is never dirty as well
  for (genvar side = 0; side < 2; side++) begin : g_pending
    a_one_pending :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {queue_patch_side[side], fetch_hit[0][side], fetch_hit[1][side], fetch_hit[2][side]}
    ));
  end

  a_merge_not_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) (merge_side & sides_held) == 2'b00);

  // Every popped book has a dirty side
  a_pop_sides :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_sides != 2'b00);

  // A direct update never meets a fetched beat, whose flag selects the queue data
  a_direct_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) go_direct |-> fetch_valid == '0);

  // The registered sides of the head book follow its dirty flags, which take the marking of
  // the cycle before only a cycle later
  a_head_sides :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> pop_sides == (head_marked ? marked_sides : head_flags));

  // Queue and FIFO bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= NUM_BOOKS);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_level - 32'(pop) < NUM_BOOKS);

endmodule
