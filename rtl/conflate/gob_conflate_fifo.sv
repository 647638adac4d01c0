// Dirty-book FIFO

module gob_conflate_fifo #(
    parameter  int unsigned DEPTH = 512,
    parameter  int unsigned WIDTH = 9,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic             next_valid,
    output logic             next_second,
    output logic [WIDTH-1:0] second_data,
    output logic [WIDTH-1:0] arrive_data,

    output logic empty
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  // Head entries cover the two-cycle read, so one pop a cycle is sustained
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_W = 2;

  logic [     AW-1:0] write_ptr;
  logic [     AW-1:0] read_ptr;
  logic [LEVEL_W-1:0] stored;
  logic [LEVEL_W-1:0] stored_then    [         2];
  logic               read_issue;
  logic [        2:1] read_pending;
  logic [  WIDTH-1:0] read_data;
  logic [  WIDTH-1:0] head_entry     [HEAD_DEPTH];
  logic [  WIDTH-1:0] head_entry_next[HEAD_DEPTH];
  logic [ HEAD_W-1:0] head_count;
  logic [ HEAD_W-1:0] head_kept;
  logic [        2:0] head_claimed;

  // Claim a head entry for every read in flight
  assign head_claimed = 3'(head_count) + 3'(read_pending[1]) + 3'(read_pending[2]) - 3'(pop);
  assign read_issue   = (stored != '0) && (head_claimed < 3'(HEAD_DEPTH));

  // Entry store; the second read port is not built, so its outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  gob_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (read_issue),
      .raddr (read_ptr),
      .rdata (read_data),
      .re2   (1'b0),
      .raddr2('0),
      .gnt2  (),
      .rdata2(),
      .we    (push),
      .waddr (write_ptr),
      .wdata (push_data),
      .wmask (1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Form the next level for both push values, so the late push only selects one. Under an if on
  // the push, synthesis shared the two adders and put the push ahead of the carry chain.
  assign stored_then[0] = read_issue ? stored - 1'b1 : stored;
  assign stored_then[1] = read_issue ? stored : stored + 1'b1;

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= '0;
      head_count   <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == AW'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= (read_ptr == AW'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored <= stored_then[push];

      read_pending[1] <= read_issue;
      read_pending[2] <= read_pending[1];

      head_count <= head_kept + HEAD_W'(read_pending[2]);
    end
  end

  // Shift the head entries on a pop and append read data behind those kept, so the head is a
  // register and no pointer selects it
  assign head_kept = head_count - HEAD_W'(pop);

  always_comb begin
    for (int unsigned index = 0; index < HEAD_DEPTH; index++) begin
      head_entry_next[index] = head_entry[index];
      if (pop && index + 1 < HEAD_DEPTH) begin
        head_entry_next[index] = head_entry[index+1];
      end
      if (read_pending[2] && head_kept == HEAD_W'(index)) begin
        head_entry_next[index] = read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < HEAD_DEPTH; index++) begin
      head_entry[index] <= head_entry_next[index];
    end
  end

  assign head_valid  = (head_count != '0);
  assign head_data   = head_entry[0];
  assign empty       = (stored == '0) && (read_pending == '0) && (head_count == '0);

  // Name both books that can become the head, for lookups that must be registered with it
  assign next_valid  = (head_kept != '0) || read_pending[2];
  assign next_second = (head_kept != '0);
  assign second_data = head_entry[1];
  assign arrive_data = read_data;

endmodule
