// Recenter trigger queue

module gob_rc_trigq
  import gob_pkg::*;
  import gob_recenter_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [STAMP_W-1:0] now,

    input logic              trig,
    input logic [BOOK_W-1:0] trig_book,
    input logic              trig_side,

    output logic        head_valid,
    output trig_entry_t head,
    output logic        head_alone,
    input  logic        pop,
    input  logic        requeue
);

  localparam int unsigned KEYS = 2 * NUM_BOOKS;
  localparam int unsigned KEY_W = BOOK_W + 1;

  logic                    in_valid;
  trig_entry_t             in_entry;
  logic        [ KEYS-1:0] pending;
  logic        [KEY_W-1:0] in_key;
  logic        [KEY_W-1:0] head_key;
  logic                    push;
  logic                    cycle_back;
  logic                    write;
  trig_entry_t             write_data;

  logic                    fetched;
  logic                    fifo_idle;
  trig_entry_t             fifo_rdata;

  // Register the trigger with its arrival stamp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= trig;
    end
  end

  always_ff @(posedge clk) begin
    in_entry.book  <= trig_book;
    in_entry.side  <= trig_side;
    in_entry.stamp <= now;
  end

  assign in_key     = {in_entry.side, in_entry.book};
  assign head_key   = {head.side, head.book};

  // Drop a trigger whose book side already waits, keeping the first arrival
  assign push       = in_valid && !pending[in_key];

  // Move a blocked head to the back, in a cycle without a new entry
  assign head_alone = fifo_idle;
  assign cycle_back = requeue && head_valid && !push;
  assign write      = push || cycle_back;
  assign write_data = push ? in_entry : head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (pop) begin
        pending[head_key] <= 1'b0;
      end
      if (push) begin
        pending[in_key] <= 1'b1;
      end
    end
  end

  // Store entries in arrival order
  /* verilator lint_off PINCONNECTEMPTY */
  gob_rc_side_fifo #(
      .WIDTH($bits(trig_entry_t))
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .write    (write),
      .wdata    (write_data),
      .head_full(head_valid),
      .fetched  (fetched),
      .rdata    (fifo_rdata),
      .stored   (),
      .idle     (fifo_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (fetched) begin
      head_valid <= 1'b1;
    end else if (pop || cycle_back) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetched) begin
      head <= fifo_rdata;
    end
  end

endmodule
