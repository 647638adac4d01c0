// Ingress port and register access checks

module gob_ingress_chk
  import gob_pkg::*;
#(
    parameter int unsigned PRICE_TICKS = WIN_TICKS
) (
    input logic clk,
    input logic rst_n,
    input logic init_done_all,
    input logic init_done,

    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [255:0] s_axis_tdata,
    input logic         evt_valid,
    input logic         beat_accept,
    input logic         replace_accept,
    input logic         clear_accept,
    input logic         held_not_clear,

    input logic                               book_tracked,
    input logic [     BOOK_W-1:0]             book_book,
    input logic [DIR_PER_ROW-1:0][BOOK_W-1:0] lane_book,
    input logic [DIR_PER_ROW-1:0]             lane_pick,
    input logic [     BOOK_W-1:0]             other_book,
    input logic [   OFFSET_W-1:0]             book_offset,
    input logic                               book_price_ok,

    input logic dir_req,
    input logic dir_ack,
    input logic base_req,
    input logic base_ack
);

  // The lanes and their pick give the resolved book
  function automatic logic [BOOK_W-1:0] picked_book(input logic [DIR_PER_ROW-1:0][BOOK_W-1:0] books,
                                                    input logic [DIR_PER_ROW-1:0] pick,
                                                    input logic [BOOK_W-1:0] other);
    logic [BOOK_W-1:0] found;
    found = other;
    for (int unsigned lane = 0; lane < DIR_PER_ROW; lane++) begin
      if (pick[lane]) begin
        found = books[lane];
      end
    end
    return found;
  endfunction

  a_lane_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_pick));

  a_lane_pick_book :
  assert property (@(posedge clk) disable iff (!rst_n) book_book == picked_book(
      lane_book, lane_pick, other_book
  ));

  a_lane_pick_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_pick != '0 |-> book_tracked);

  // Refuse beats in reset and during the walk
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_tready_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_all |-> !s_axis_tready);

  // Hold an offered beat until it is taken
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ));

  // Issue exactly the handshaken beats
  a_issue_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid == $past(
      s_axis_tvalid && s_axis_tready
  ));

  a_replace_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    replace_accept |-> s_axis_tvalid && s_axis_tready);

  a_clear_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_accept |-> beat_accept && !replace_accept);

  a_beat_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_accept == (s_axis_tvalid && s_axis_tready));

  // Offer a held beat that is not a CLEAR again in the next cycle
  a_held_not_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_not_clear |=> s_axis_tvalid && !clear_accept);

  // Keep the book results known and in the price range
  a_book_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({book_tracked, book_price_ok}));

  a_offset_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    book_price_ok |-> (32'(book_offset) < PRICE_TICKS));

  // Answer each register request once, only after the walk
  a_dir_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ack |-> dir_req && init_done);

  a_dir_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dir_ack |=> !dir_ack);

  a_base_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) base_ack |-> base_req && init_done);

  a_base_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) base_ack |=> !base_ack);

  // Finish the walk only once per reset
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

endmodule
