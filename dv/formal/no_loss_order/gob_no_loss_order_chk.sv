// Conflation checks on order, loss and publication delay

module gob_no_loss_order_chk
  import gob_pkg::*;
#(
    parameter int unsigned READY_BOUND = 2 * NUM_BOOKS + 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              view_valid,
    input logic [       1:0] view_side_mask,
    input logic [BOOK_W-1:0] view_book,
    input logic [ SEQ_W-1:0] view_seq,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [     511:0] m_axis_tdata
);

  localparam int unsigned KEY_W = BOOK_W + 1;

  gob_update_t             beat;
  logic                    beat_taken;
  logic        [KEY_W-1:0] beat_key;

  // Unpublished changes of each book side by index from 1, with the seq each carried
  logic        [SEQ_W-1:0] history        [logic [KEY_W-1:0]] [int unsigned];
  int unsigned             writes         [logic [KEY_W-1:0]];
  int unsigned             published      [logic [KEY_W-1:0]];
  int unsigned             target         [logic [KEY_W-1:0]];
  int unsigned             waited         [logic [KEY_W-1:0]];

  logic                    out_of_order_q;
  logic                    late_q;
  logic                    held_valid_q;
  logic        [    511:0] held_data_q;

  assign beat       = gob_update_t'(m_axis_tdata);
  assign beat_taken = m_axis_tvalid && m_axis_tready;
  assign beat_key   = {beat.book[BOOK_W-1:0], beat.side};

  // Match each beat to the newest change of its side with its seq, at or after the change that
  // the side last published. The upstream seq may jump back, so order is kept by change index.
  // Time the oldest unpublished change of each side in ready cycles until it or a later change
  // is out, then take the newest change.
  always @(posedge clk) begin
    logic        [KEY_W-1:0] key;
    int unsigned             found;
    out_of_order_q <= 1'b0;
    late_q         <= 1'b0;
    if (!rst_n) begin
      history.delete();
      writes.delete();
      published.delete();
      target.delete();
      waited.delete();
    end else begin
      if (beat_taken) begin
        found = 0;
        if (writes.exists(beat_key)) begin
          for (int unsigned index = published[beat_key]; index <= writes[beat_key]; index++) begin
            if (index >= 1 && history[beat_key][index] == beat.seq) begin
              found = index;
            end
          end
        end
        if (found == 0) begin
          out_of_order_q <= 1'b1;
        end else begin
          for (int unsigned index = published[beat_key]; index < found; index++) begin
            history[beat_key].delete(index);
          end
          published[beat_key] = found;
          if (target[beat_key] != 0 && found >= target[beat_key]) begin
            target[beat_key] = (writes[beat_key] > found) ? writes[beat_key] : 0;
            waited[beat_key] = 0;
          end
        end
      end
      foreach (target[side_key]) begin
        if (target[side_key] != 0 && m_axis_tready) begin
          waited[side_key] = waited[side_key] + 1;
          if (waited[side_key] >= READY_BOUND) begin
            late_q <= 1'b1;
          end
        end
      end
      for (int side = 0; side < 2; side++) begin
        if (view_valid && view_side_mask[side]) begin
          key = {view_book, 1'(side)};
          if (!writes.exists(key)) begin
            writes[key]    = 0;
            published[key] = 0;
            target[key]    = 0;
            waited[key]    = 0;
          end
          writes[key] = writes[key] + 1;
          history[key][writes[key]] = view_seq;
          if (target[key] == 0) begin
            target[key] = writes[key];
            waited[key] = 0;
          end
        end
      end
    end
  end

  // Hold an offered beat until it is taken
  always_ff @(posedge clk) begin
    held_valid_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_data_q  <= m_axis_tdata;
  end

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid_q |-> m_axis_tvalid && m_axis_tdata == held_data_q);

  // Publish each side in change order, and only changes that were made
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_order_q);

  // Publish every change, or a later one of its side, within the bound of ready cycles
  a_published :
  assert property (@(posedge clk) disable iff (!rst_n) !late_q);

endmodule
