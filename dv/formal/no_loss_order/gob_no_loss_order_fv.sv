// Conflation proof harness

module gob_no_loss_order_fv
  import gob_pkg::*;
#(
    parameter int unsigned READY_BOUND = 24
) (
    input logic clk,
    input logic rst_n,

    // View changes at S12
    input logic                      view_valid,
    input logic       [         1:0] view_side_mask,
    input logic       [  BOOK_W-1:0] view_book,
    input logic       [LOCATE_W-1:0] view_locate,
    input gob_state_e                view_state,
    input logic       [   SEQ_W-1:0] view_seq,
    input logic       [    TS_W-1:0] view_timestamp,
    input gob_view_t                 view_bid,
    input gob_view_t                 view_ask,
    input gob_slot_t                 slot_s12,

    // Output backpressure
    input logic m_axis_tready,

    // Book under watch, held for the whole trace
    input logic [BOOK_W-1:0] watch_book
);

  gob_book_if book_bus ();
  gob_view_if view_bus ();
  gob_stat_if stat_bus ();

  logic                                first_q = 1'b1;
  logic                                init_done;
  logic                                m_axis_tvalid;
  logic        [     511:0]            m_axis_tdata;
  logic                                m_axis_tlast;
  gob_update_t                         beat;

  logic        [BOOK_W-1:0]            watch_book_q;
  logic                                watch_write;
  logic                                watch_beat;
  logic        [ SEQ_W-1:0]            version_q;
  logic        [       1:0][SEQ_W-1:0] latest_q;
  logic        [       1:0][SEQ_W-1:0] published_q;
  logic        [       1:0]            armed_q;
  logic        [       1:0][SEQ_W-1:0] target_q;
  logic        [       1:0][      7:0] waited_q;
  logic                                held_valid_q;
  logic        [     511:0]            held_data_q;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // Hold the watched book
  always_ff @(posedge clk) begin
    watch_book_q <= watch_book;
  end

  always_comb begin
    assume (watch_book == watch_book_q);
  end

  // Drive the view interface and the S12 slot from free inputs
  assign view_bus.valid = view_valid;
  assign view_bus.side_mask = view_side_mask;
  assign view_bus.book = view_book;
  assign view_bus.locate = view_locate;
  assign view_bus.state = view_state;
  assign view_bus.seq = view_seq;
  assign view_bus.timestamp = view_timestamp;
  assign view_bus.view[SIDE_BID] = view_bid;
  assign view_bus.view[SIDE_ASK] = view_ask;

  // Only the gap of the S3 book interface reaches conflation
  assign book_bus.tracked = slot_s12.tracked;
  assign book_bus.book = slot_s12.book;
  assign book_bus.gap = slot_s12.gap;
  assign book_bus.offset = '0;
  assign book_bus.price_ok = 1'b0;
  assign book_bus.base = '0;

  // Tag every change of the watched book with the next version, carried in seq, and mark each
  // side's view with the version and the side, so a beat shows which change it holds
  assign watch_write = rst_n && view_valid && view_side_mask != 2'b00 && view_book == watch_book_q;

  always_comb begin
    assume (!watch_write || view_seq == version_q + 1'b1);
  end

  always_comb begin
    assume (!watch_write || (view_bid.best_qty == view_seq && view_bid.best_count == CNT_W'(0)
                             && view_ask.best_qty == view_seq && view_ask.best_count == CNT_W'(1)));
  end

  // Clear every other field, and all of another book's word, so that the search stays on the
  // order of changes. A word of another book in a watched beat then shows as version 0.
  always_comb begin
    assume (view_locate == '0 && view_state == ST_LIVE && view_timestamp == '0);
  end

  always_comb begin
    assume (view_bid.nlevels == '0 && view_bid.best_price == '0 && view_bid.depth == '0
            && view_ask.nlevels == '0 && view_ask.best_price == '0 && view_ask.depth == '0);
  end

  always_comb begin
    assume (view_book == watch_book_q
            || (view_seq == '0 && view_bid.best_qty == '0 && view_bid.best_count == '0
                && view_ask.best_qty == '0 && view_ask.best_count == '0));
  end

  // Unit under proof
  gob_conflate u_conflate (
      .clk          (clk),
      .rst_n        (rst_n),
      .book         (book_bus.reader),
      .view         (view_bus.conflate),
      .stat         (stat_bus.conflate),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .init_done    (init_done)
  );

  assign beat = gob_update_t'(m_axis_tdata);
  assign watch_beat = m_axis_tvalid && m_axis_tready && beat.book == 9'(watch_book_q);

  // Follow the versions written and published per side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version_q   <= '0;
      latest_q    <= '0;
      published_q <= '0;
    end else begin
      if (watch_write) begin
        version_q <= view_seq;
      end
      for (int side = 0; side < 2; side++) begin
        if (watch_write && view_side_mask[side]) begin
          latest_q[side] <= view_seq;
        end
        if (watch_beat && beat.side == 1'(side)) begin
          published_q[side] <= beat.seq;
        end
      end
    end
  end

  // Time the oldest unpublished change of each side in ready cycles, until it or a later change
  // of the side is published, then take the newest change as the next target
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q  <= '0;
      target_q <= '0;
      waited_q <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        if (armed_q[side]) begin
          if (published_q[side] >= target_q[side]
              || (watch_beat && beat.side == 1'(side) && beat.seq >= target_q[side])) begin
            armed_q[side] <= 1'b0;
          end else if (m_axis_tready && waited_q[side] != '1) begin
            waited_q[side] <= waited_q[side] + 1'b1;
          end
        end else if (latest_q[side] != published_q[side]) begin
          armed_q[side]  <= 1'b1;
          target_q[side] <= latest_q[side];
          waited_q[side] <= '0;
        end
      end
    end
  end

  // Hold an offered beat until it is taken
  always_ff @(posedge clk) begin
    held_valid_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_data_q  <= m_axis_tdata;
  end

`ifndef GOB_FV_BOUND_ONLY
  a_beat_held :
  assert property (@(posedge clk)
    !rst_n || !held_valid_q || (m_axis_tvalid && m_axis_tdata == held_data_q));

  // Publish each side in change order, never the same change twice
  a_in_order :
  assert property (@(posedge clk) !rst_n || !watch_beat || beat.seq > published_q[beat.side]);

  // Publish only changes that were made
  a_no_phantom :
  assert property (@(posedge clk) !rst_n || !watch_beat || beat.seq <= latest_q[beat.side]);

  // Carry the view of the right change and side
  a_view_matches :
  assert property (@(posedge clk)
    !rst_n || !watch_beat
    || (beat.best_qty == beat.seq && beat.best_count == CNT_W'(beat.side)));

`endif

`ifndef GOB_FV_ORDER_ONLY
  // Publish every change, or a later one of its side, within the bound of ready cycles
  a_published_bid :
  assert property (@(posedge clk) !rst_n || waited_q[SIDE_BID] < 8'(READY_BOUND));

  a_published_ask :
  assert property (@(posedge clk) !rst_n || waited_q[SIDE_ASK] < 8'(READY_BOUND));

`endif

  // Reach conflation of a held change and a published watched side
  c_conflated :
  cover property (@(posedge clk) rst_n && watch_beat && beat.seq > published_q[beat.side] + 1);

  c_long_wait :
  cover property (@(posedge clk) rst_n && waited_q[SIDE_BID] >= 8'd8);

  c_both_sides :
  cover property (@(posedge clk) rst_n && watch_beat && beat.side == SIDE_ASK
                  && published_q[SIDE_BID] == beat.seq);

endmodule
