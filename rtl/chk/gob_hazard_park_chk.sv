// Park queue checks

module gob_hazard_park_chk
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   clear_accept,
    input logic                   clear_hold_go,
    input logic [PARK_QUEUES-1:0] clear_pick,
    input logic [PARK_QUEUES-1:0] free,
    input logic [PARK_QUEUES-1:0] bound,
    input logic [     BOOK_W-1:0] book         [PARK_QUEUES],
    input logic [      PARK_AW:0] wr           [PARK_QUEUES],
    input logic [      PARK_AW:0] rd           [PARK_QUEUES],
    input logic [      PARK_AW:0] used         [PARK_QUEUES],

    input logic                      s3_event,
    input logic                      s3_replay,
    input logic       [PARK_Q_W-1:0] s3_queue,
    input gob_event_t                s3_evt,
    input logic                      s3_tracked,
    input logic       [  BOOK_W-1:0] s3_book,
    input logic                      s3_park,
    input logic                      park_write,
    input logic       [PARK_Q_W-1:0] hit_index,
    input logic                      commit,

    input logic [            1:0] claim_req,
    input logic [            1:0] claim_gnt,
    input logic [PARK_QUEUES-1:0] release_any,
    input logic [PARK_QUEUES-1:0] quiet
);

  gob_event_t expected [NUM_BOOKS][$];
  logic       s3_pass;
  logic       order_ok;

  // Keep every queue within its depth
  for (genvar q = 0; q < PARK_QUEUES; q++) begin : g_queue
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(used[q]) <= PARK_DEPTH);

    a_release_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) release_any[q] |-> quiet[q]);

    for (genvar r = q + 1; r < PARK_QUEUES; r++) begin : g_other
      a_one_queue_a_book :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(bound[q] && bound[r] && book[q] == book[r]));
    end
  end

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_write |-> 32'(used[hit_index]) < PARK_DEPTH);

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> wr[s3_queue] != rd[s3_queue]);

  // Resolve a replayed slot to the book of its own queue, whatever the directory holds now
  a_replay_book :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_event && s3_replay |-> s3_tracked && s3_book == book[s3_queue]);

  // Reserve a queue for a CLEAR taken while one is free, and for a waiting CLEAR when it goes
  a_clear_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((clear_accept && (|free)) || clear_hold_go) || (|(clear_pick & free)));

  a_clear_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear_accept && clear_hold_go));

  // Grant at most one claim, only when asked
  a_claim_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      claim_gnt
  ) && (claim_gnt & ~claim_req) == '0);

  // Pass each book's events out of S3 in arrival order
  always_comb begin
    s3_pass  = s3_event && s3_tracked && !s3_park;
    order_ok = 1'b1;
    if (s3_pass) begin
      if (expected[s3_book].size() == 0) begin
        order_ok = !s3_replay;
      end else begin
        order_ok = expected[s3_book][0] == s3_evt;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BOOKS; b++) begin
        expected[b].delete();
      end
    end else if (s3_event && s3_tracked) begin
      if (!s3_replay) begin
        expected[s3_book].push_back(s3_evt);
      end
      if (!s3_park) begin
        void'(expected[s3_book].pop_front());
      end
    end
  end

  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n) s3_pass |-> order_ok);

endmodule
