// Cover points of the dirty-book queue

module gob_cover_conflate
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              view_valid,
    input logic [BOOK_W-1:0] view_book,

    input logic              push,
    input logic              pop,
    input logic              head_valid,
    input logic [BOOK_W-1:0] head_book
);

  int unsigned queued;

  covergroup cp15_pop_meets_change with function sample (logic hit);
    hit_cp: coverpoint hit {bins same_book = {1'b1};}
  endgroup

  covergroup cp22_every_book_dirty with function sample (logic hit);
    hit_cp: coverpoint hit {bins queue_full = {1'b1};}
  endgroup

  cp15_pop_meets_change cp15 = new();
  cp22_every_book_dirty cp22 = new();

  // Count the queued books and sample a pop that meets a change
  always @(posedge clk) begin
    if (!rst_n) begin
      queued <= 0;
    end else begin
      queued <= queued + (push ? 1 : 0) - (pop && head_valid ? 1 : 0);
      if (queued == NUM_BOOKS) begin
        cp22.sample(1'b1);
      end
      if (pop && head_valid && view_valid && view_book == head_book) begin
        cp15.sample(1'b1);
      end
    end
  end

endmodule
