// Book states and epochs

module gob_snap
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gob_pipe_if.unit pipe,
    gob_book_if.reader book,
    gob_bookst_if.snap bookst,
    gob_bookctl_if.snap bookctl
);

  gob_state_e [NUM_BOOKS-1:0]              state;
  logic       [NUM_BOOKS-1:0][EPOCH_W-1:0] epoch;

  logic       [   BOOK_W-1:0]              book_s12;
  logic                                    mark_s12;
  gob_state_e                              state_before_s12;

  logic                                    ctl_go;
  logic                                    ctl_ack_q;
  gob_state_e                              ctl_state_q;
  logic       [  EPOCH_W-1:0]              ctl_epoch_q;

  // Mark STALE from the slot in S12
  assign book_s12 = pipe.s[12].book;
  assign state_before_s12 = state[book_s12];
  assign mark_s12         = pipe.s[12].valid && pipe.s[12].tracked && !pipe.s[12].parked
                         && ((pipe.s[12].exc == EXC_PRICE_RANGE) || pipe.s[12].lvl_overflow);

  assign bookst.state_s12 = mark_s12 ? ST_STALE : state_before_s12;
  assign bookst.state_changed_s12 = mark_s12 && (state_before_s12 != ST_STALE);

  // Look up epochs
  assign bookst.epoch_s3 = epoch[book.book];
  assign bookst.sweep_epoch = epoch[bookst.sweep_book];
  assign bookst.far_sweep_epoch = epoch[bookst.far_sweep_book];
  assign bookst.rc_epoch = epoch[bookst.rc_book];

  // Suppress publication while a book is rebuilt
  assign bookst.quiet_s12 = state_before_s12 == ST_BUILDING;

  // Act once per register request
  assign ctl_go = bookctl.req && !ctl_ack_q;

  // Update book states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: ST_LIVE};
    end else begin
      if (mark_s12) begin
        state[book_s12] <= ST_STALE;
      end
      if (ctl_go && bookctl.mark_stale) begin
        state[bookctl.book] <= ST_STALE;
      end
    end
  end

  // Reset epochs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end
  end

  // Answer register requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_ack_q   <= 1'b0;
      ctl_state_q <= ST_LIVE;
      ctl_epoch_q <= '0;
    end else begin
      ctl_ack_q <= ctl_go;
      if (ctl_go) begin
        ctl_state_q <= bookctl.mark_stale ? ST_STALE : state[bookctl.book];
        ctl_epoch_q <= epoch[bookctl.book];
      end
    end
  end

  assign bookctl.ack   = ctl_ack_q;
  assign bookctl.state = ctl_state_q;
  assign bookctl.epoch = ctl_epoch_q;

endmodule
