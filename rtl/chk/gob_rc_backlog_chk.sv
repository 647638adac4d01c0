// Held pull backlog checks

module gob_rc_backlog_chk
  import gob_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   accept,
    input logic                   pop,
    input logic                   head_valid,
    input logic                   loaded,
    input logic                   head_waiting,
    input logic                   pair_waiting,
    input logic                   head_pair,
    input logic [     BOOK_W+1:0] stored,
    input logic                   empty,
    input logic                   event_valid,
    input logic [     BOOK_W-1:0] event_book,
    input logic [     BOOK_W-1:0] push_book,
    input logic [PARK_QUEUES-1:0] tag_pushed,
    input logic [     BOOK_W-1:0] tag_book    [PARK_QUEUES],
    input logic [            1:0] hold_count  [PARK_QUEUES],
    input logic [     BOOK_W-1:0] hold_book   [PARK_QUEUES]
);

  localparam int unsigned KEYS = 2 * NUM_BOOKS;

  // Pop only a head whose header is complete
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // Every loaded head still waits
  a_head_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> head_waiting);

  // The second side of a loaded pair still waits
  a_pair_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) loaded && head_pair |-> pair_waiting);

  // One entry per book side bounds the queue at its depth
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored) <= KEYS);

  a_accept_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> push);

  // An event and a held request in one cycle come from one slot, so one header row serves both
  a_header_one_book :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid && push |-> event_book == push_book);

  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !head_valid && stored == '0);

  // Tags of cleared books: one book a park queue, and at most its two sides
  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_tag
    a_tag_one_book :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_pushed[q] && hold_count[q] != '0
        |-> hold_book[q] == push_book && tag_book[q] == push_book);

    a_tag_two_sides :
    assert property (@(posedge clk) disable iff (!rst_n) hold_count[q] != 2'd3);
  end

endmodule
