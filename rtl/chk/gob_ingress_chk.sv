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

    input logic              dir_re,
    input logic              replay_s1,
    input logic              replay_s3,
    input logic              slot_tracked_s3,
    input logic [BOOK_W-1:0] slot_book_s3,

    input logic dir_req,
    input logic dir_ack,
    input logic dir_re2,
    input logic dir_gnt2,
    input logic base_req,
    input logic base_ack,
    input logic base_re2,
    input logic base_gnt2
);

  localparam int unsigned READ_BOUND = 18;

  int unsigned dir_refused_q;
  int unsigned base_refused_q;
  logic        dir_replace_q;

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

  // Take the book of a replayed slot from the slot, never from the directory
  a_replay_no_dir :
  assert property (@(posedge clk) disable iff (!rst_n) replay_s1 |-> !dir_re);

  a_replay_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_s3 |-> book_tracked == slot_tracked_s3 && book_book == slot_book_s3);

  // Count the refused cycles of each register read and note a REPLACE taken meanwhile
  always_ff @(posedge clk) begin
    if (!rst_n || !dir_re2 || dir_gnt2) begin
      dir_refused_q <= 0;
      dir_replace_q <= 1'b0;
    end else begin
      dir_refused_q <= dir_refused_q + 1;
      dir_replace_q <= dir_replace_q || replace_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !base_re2 || base_gnt2) begin
      base_refused_q <= 0;
    end else begin
      base_refused_q <= base_refused_q + 1;
    end
  end

  // Grant a register read at most 18 cycles after its first refusal, a directory read 19 after a
  // REPLACE
  a_dir_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    dir_re2 && !dir_gnt2 |-> dir_refused_q < READ_BOUND + 32'(dir_replace_q || replace_accept));

  a_base_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    base_re2 && !base_gnt2 |-> base_refused_q < READ_BOUND);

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
