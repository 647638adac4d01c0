// Output beat queue

module gob_conflate_beatq #(
    parameter  int unsigned DEPTH   = 5,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             write_first,
    input logic [WIDTH-1:0] data_first,
    input logic             write_second,
    input logic [WIDTH-1:0] data_second,

    input  logic               read,
    output logic [  WIDTH-1:0] head,
    output logic [COUNT_W-1:0] count,

    output logic [DEPTH-1:0] held,
    output logic [WIDTH-1:0] entries[DEPTH],
    input logic [DEPTH-1:0] patch,
    input logic [WIDTH-1:0] patch_data[DEPTH]
);

  logic [WIDTH-1:0] entry[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] write_ptr_next;
  logic [PTR_W-1:0] read_ptr;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign write_ptr_next = advance(write_ptr);

  // Pointers and count; a second write always comes with a first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (write_first && write_second) begin
        write_ptr <= advance(write_ptr_next);
      end else if (write_first) begin
        write_ptr <= write_ptr_next;
      end
      if (read) begin
        read_ptr <= advance(read_ptr);
      end
      count <= count + COUNT_W'(write_first) + COUNT_W'(write_second) - COUNT_W'(read);
    end
  end

  // Mark entries that stay queued past this cycle
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      logic [PTR_W:0] distance;
      distance = (PTR_W'(index) >= read_ptr) ? (PTR_W + 1)'(index) - (PTR_W + 1)'(read_ptr)
                                            : (PTR_W + 1)'(index + DEPTH) - (PTR_W + 1)'(read_ptr);
      held[index] = ((PTR_W + 1)'(count) > distance) && !(read && distance == '0);
    end
  end

  // Entries; writes go to free entries and patches to held ones
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (write_first && write_ptr == PTR_W'(index)) begin
        entry[index] <= data_first;
      end else if (write_second && write_ptr_next == PTR_W'(index)) begin
        entry[index] <= data_second;
      end else if (patch[index]) begin
        entry[index] <= patch_data[index];
      end
    end
  end

  // Select the head by compare, so no pointer value reads past the last entry
  always_comb begin
    head = entry[0];
    for (int unsigned index = 1; index < DEPTH; index++) begin
      if (read_ptr == PTR_W'(index)) begin
        head = entry[index];
      end
    end
  end

  assign entries = entry;

endmodule
