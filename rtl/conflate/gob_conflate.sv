// Conflation and output

module gob_conflate
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gob_book_if.reader   book,
    gob_view_if.conflate view,
    gob_stat_if.conflate stat,

    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [511:0] m_axis_tdata,
    output logic         m_axis_tlast,

    output logic init_done
);

  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FETCH_STAGES = 3;

  // Publish store word, one store per side
  typedef struct packed {
    logic [LOCATE_W-1:0] locate;
    gob_state_e          state;
    logic [SEQ_W-1:0]    seq;
    logic [TS_W-1:0]     timestamp;
    gob_view_t           view;
  } publish_word_t;

  localparam int unsigned PUBLISH_W = $bits(publish_word_t);

  // One queued output beat
  typedef struct packed {
    logic              direct;
    logic [BOOK_W-1:0] book;
    logic              side;
    publish_word_t     word;
  } out_beat_t;

  localparam int unsigned BEAT_W = $bits(out_beat_t);

  function automatic logic [2:0] side_count(input logic [1:0] sides);
    return 3'(sides[0]) + 3'(sides[1]);
  endfunction

  // Per-book flags, and a pending gap per book side
  logic          [   NUM_BOOKS-1:0]                  dirty;
  logic          [   NUM_BOOKS-1:0][            1:0] dirty_sides;
  logic                                              view_marked;
  logic          [   NUM_BOOKS-1:0][            1:0] gap_pending;

  // View change at S12
  logic          [             1:0]                  store_write;
  publish_word_t                                     write_word       [          2];
  logic          [             1:0][QUEUE_DEPTH-1:0] queue_patch_side;
  logic          [             1:0]                  queue_hit;
  logic          [FETCH_STAGES-1:0][            1:0] fetch_hit;
  logic          [             1:0]                  merge_side;
  logic          [             1:0]                  fresh_sides;
  logic                                              fresh;
  logic                                              pop_same_book;
  logic                                              book_dirty;
  logic          [             1:0]                  sides_held;
  logic                                              direct_open;
  logic                                              room_ready;
  logic                                              room_wait;
  logic                                              go_direct_ready;
  logic                                              go_direct_wait;
  logic                                              push_ready;
  logic                                              push_wait;
  logic                                              go_direct;
  logic                                              go_queued;
  logic                                              push;
  logic                                              conflated;

  // Dirty-book FIFO and pops
  logic                                              fifo_head_valid;
  logic          [      BOOK_W-1:0]                  pop_book;
  logic                                              fifo_next_valid;
  logic                                              fifo_next_second;
  logic          [      BOOK_W-1:0]                  second_book;
  logic          [      BOOK_W-1:0]                  arrive_book;
  logic          [             1:0]                  new_sides;
  logic          [             1:0]                  second_sides;
  logic          [             1:0]                  arrive_sides;
  logic          [             1:0]                  next_sides;
  logic          [             1:0]                  head_sides;
  logic                                              marked_valid;
  logic          [      BOOK_W-1:0]                  marked_book;
  logic          [             1:0]                  marked_sides;
  logic          [             1:0]                  pop_sides;
  logic                                              fifo_empty;
  logic                                              pop;
  logic          [             3:0]                  credits_used;
  logic          [             1:0]                  store_read;
  logic          [   PUBLISH_W-1:0]                  store_rdata      [          2];

  // Publish store reads in flight, with newer views taken on the way
  logic          [             2:1]                  fetch_valid;
  logic          [             2:1][     BOOK_W-1:0] fetch_book;
  logic          [             2:1][            1:0] fetch_sides;
  logic          [             2:1][            1:0] fetch_merged;
  publish_word_t [             2:1][            1:0] fetch_word;
  publish_word_t                                     fetch_out        [          2];

  // Output queue, format and beat register
  logic                                              first_write;
  out_beat_t                                         first_beat;
  logic                                              second_write;
  out_beat_t                                         second_beat;
  logic                                              dequeue;
  logic          [      BEAT_W-1:0]                  queue_head;
  out_beat_t                                         head_beat;
  logic          [ QUEUE_CNT_W-1:0]                  queue_count;
  logic          [ QUEUE_DEPTH-1:0]                  queue_held;
  logic          [      BEAT_W-1:0]                  queue_entries    [QUEUE_DEPTH];
  out_beat_t                                         queue_beat       [QUEUE_DEPTH];
  logic          [ QUEUE_DEPTH-1:0]                  queue_patch;
  logic          [      BEAT_W-1:0]                  queue_patch_data [QUEUE_DEPTH];
  gob_update_t                                       formatted;
  logic          [            31:0]                  msg_base;
  logic                                              dequeued;
  logic          [            31:0]                  msg_count;
  logic                                              out_valid;
  logic                                              out_direct;
  logic          [      BOOK_W-1:0]                  out_book;
  logic                                              out_side;
  logic                                              out_gap;
  logic                                              out_taken;
  logic                                              gap_set;
  logic                                              gap_moved;
  logic                                              gap_clear;
  logic                                              format_cleared;

  // Build the publish store words
  for (genvar side = 0; side < 2; side++) begin : g_word
    assign write_word[side].locate    = view.locate;
    assign write_word[side].state     = view.state;
    assign write_word[side].seq       = view.seq;
    assign write_word[side].timestamp = view.timestamp;
    assign write_word[side].view      = view.view[side];
    assign store_write[side]          = view.valid && view.side_mask[side];
  end

  // Find queued beats of the changed sides, except a head beat that is formatted now
  always_comb begin
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      out_beat_t patched;
      for (int unsigned side = 0; side < 2; side++) begin
        queue_patch_side[side][index] = queue_held[index] && store_write[side]
                                     && queue_beat[index].book == view.book
                                     && queue_beat[index].side == 1'(side);
      end
      queue_patch[index]      = queue_patch_side[0][index] || queue_patch_side[1][index];
      patched                 = queue_beat[index];
      patched.word            = write_word[queue_beat[index].side];
      queue_patch_data[index] = patched;
    end
  end

  // Find the changed sides among queued beats and publish store reads in flight
  for (genvar side = 0; side < 2; side++) begin : g_hit
    assign queue_hit[side] = queue_patch_side[side] != '0;
    assign fetch_hit[0][side] = store_write[side] && pop && pop_book == view.book
                             && pop_sides[side];
    assign fetch_hit[1][side] = store_write[side] && fetch_valid[1]
                             && fetch_book[1] == view.book && fetch_sides[1][side];
    assign fetch_hit[2][side] = store_write[side] && fetch_valid[2]
                             && fetch_book[2] == view.book && fetch_sides[2][side];
  end

  // Merge a change into the beat of its side that is still on its way out. A two-side change
  // whose ask beat is queued and whose bid is not sends the ask first.
  assign merge_side = queue_hit | fetch_hit[0] | fetch_hit[1] | fetch_hit[2];
  assign fresh_sides = store_write & ~merge_side;
  assign fresh = fresh_sides != 2'b00;

  // Classify fresh sides. A change in its book's pop cycle counts as after the pop.
  // The flags lag by the marking of the cycle before, which is merged here
  assign pop_same_book = pop && (pop_book == view.book);
  assign view_marked = marked_valid && (marked_book == view.book);
  assign book_dirty = (dirty[view.book] || view_marked) && !pop_same_book;
  assign sides_held = pop_same_book ? 2'b00 : view_marked ? marked_sides : dirty_sides[view.book];

  // Allow at most one beat ahead of a direct update, so its first beat leaves at S14
  assign room_ready = (queue_count <= QUEUE_CNT_W'(2'd2));
  assign room_wait  = (queue_count <= QUEUE_CNT_W'(1'b1))
                   || ((queue_count == QUEUE_CNT_W'(2'd2)) && !out_valid);

  // Decide for both values of m_axis_tready, which then only selects, to keep the port off the
  // view and FIFO logic
  assign direct_open = fresh && fifo_empty && (fetch_valid == '0) && !book_dirty;
  assign go_direct_ready = direct_open && room_ready;
  assign go_direct_wait = direct_open && room_wait;
  assign push_ready = fresh && !book_dirty && !go_direct_ready;
  assign push_wait = fresh && !book_dirty && !go_direct_wait;

  assign go_direct = m_axis_tready ? go_direct_ready : go_direct_wait;
  assign go_queued = fresh && !go_direct;
  assign push = m_axis_tready ? push_ready : push_wait;
  assign conflated = (merge_side != 2'b00) || (go_queued && ((sides_held & fresh_sides) != 2'b00));

  // Mark dirty from the held marking
  // m_axis_tready settles the marking late in the cycle, so the flags take it a cycle later
  // from the marked registers, and every reader merges the held marking. A pop in the landing
  // cycle came after the marking and still clears the book.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty       <= '0;
      dirty_sides <= '0;
    end else begin
      if (marked_valid) begin
        dirty[marked_book]       <= 1'b1;
        dirty_sides[marked_book] <= marked_sides;
      end
      if (pop) begin
        dirty[pop_book]       <= 1'b0;
        dirty_sides[pop_book] <= 2'b00;
      end
    end
  end

  // Queue dirty books
  gob_conflate_fifo #(
      .DEPTH(NUM_BOOKS),
      .WIDTH(BOOK_W)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  (view.book),
      .pop        (pop),
      .head_valid (fifo_head_valid),
      .head_data  (pop_book),
      .next_valid (fifo_next_valid),
      .next_second(fifo_next_second),
      .second_data(second_book),
      .arrive_data(arrive_book),
      .empty      (fifo_empty)
  );

  // Pop when the output queue has room for two beats past those already claimed
  assign credits_used = 4'(queue_count) + (fetch_valid[1] ? 4'(side_count(
      fetch_sides[1]
  )) : 4'd0) + (fetch_valid[2] ? 4'(side_count(
      fetch_sides[2]
  )) : 4'd0);
  assign pop = fifo_head_valid && (credits_used + 4'd2 <= 4'(QUEUE_DEPTH));
  assign store_read = pop ? pop_sides : 2'b00;

  assign new_sides = sides_held | fresh_sides;

  // Register the dirty sides of the next head book with the head, as the flags will stand then.
  // Both books that can become the head are looked up from registers, and the pop only picks
  // one, to keep the book lookup off the pop path.
  function automatic logic [1:0] sides_then(
      input logic [BOOK_W-1:0] next, input logic [1:0] flags, input logic popped,
      input logic [BOOK_W-1:0] popped_book, input logic held, input logic [BOOK_W-1:0] held_book,
      input logic [1:0] held_sides);
    if (popped && (popped_book == next)) begin
      return 2'b00;
    end
    if (held && (held_book == next)) begin
      return held_sides;
    end
    return flags;
  endfunction

  always_comb begin
    second_sides = sides_then(second_book, dirty_sides[second_book], pop, pop_book, marked_valid,
                              marked_book, marked_sides);
    arrive_sides = sides_then(arrive_book, dirty_sides[arrive_book], pop, pop_book, marked_valid,
                              marked_book, marked_sides);
  end

  always_comb begin
    if (fifo_head_valid && !pop) begin
      next_sides = pop_sides;
    end else if (fifo_next_second) begin
      next_sides = second_sides;
    end else begin
      next_sides = arrive_sides;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_sides <= 2'b00;
    end else if (fifo_next_valid) begin
      head_sides <= next_sides;
    end
  end

  // Hold each marking for a cycle and apply it to the head then. The head register misses the
  // marking of the cycle before, because that cycle ends with the view, so the held copy takes
  // its place. A marking in the pop cycle of its book came after the pop and is held too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_valid <= 1'b0;
      marked_book  <= '0;
      marked_sides <= 2'b00;
    end else begin
      marked_valid <= go_queued;
      marked_book  <= view.book;
      marked_sides <= new_sides;
    end
  end

  assign pop_sides = (marked_valid && (marked_book == pop_book)) ? marked_sides : head_sides;

  // Publish stores; the second read port is not built, so its outputs stay open
  for (genvar side = 0; side < 2; side++) begin : g_store
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(NUM_BOOKS),
        .WIDTH(PUBLISH_W)
    ) u_store (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (store_read[side]),
        .raddr (pop_book),
        .rdata (store_rdata[side]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (),
        .rdata2(),
        .we    (store_write[side]),
        .waddr (view.book),
        .wdata (write_word[side]),
        .wmask (1'b1)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Track publish store reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= '0;
      fetch_book   <= '0;
      fetch_sides  <= '0;
      fetch_merged <= '0;
    end else begin
      fetch_valid[1]  <= pop;
      fetch_book[1]   <= pop_book;
      fetch_sides[1]  <= store_read;
      fetch_merged[1] <= fetch_hit[0];
      fetch_valid[2]  <= fetch_valid[1];
      fetch_book[2]   <= fetch_book[1];
      fetch_sides[2]  <= fetch_sides[1];
      fetch_merged[2] <= fetch_merged[1] | fetch_hit[1];
    end
  end

  // Keep views that arrive during a read, because the store returns the word it held at the read
  always_ff @(posedge clk) begin
    for (int unsigned side = 0; side < 2; side++) begin
      if (fetch_hit[0][side]) begin
        fetch_word[1][side] <= write_word[side];
      end
      if (fetch_hit[1][side]) begin
        fetch_word[2][side] <= write_word[side];
      end else begin
        fetch_word[2][side] <= fetch_word[1][side];
      end
    end
  end

  // Pick the newest view of each fetched side
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      if (fetch_hit[2][side]) begin
        fetch_out[side] = write_word[side];
      end else if (fetch_merged[2][side]) begin
        fetch_out[side] = fetch_word[2][side];
      end else begin
        fetch_out[side] = publish_word_t'(store_rdata[side]);
      end
    end
  end

  // Select queue writes, the bid side first when both are sent. A direct update never meets a
  // fetch at S2, so the registered fetch flag picks the beat data and the late direct decision,
  // which waits on m_axis_tready, only enables the writes.
  always_comb begin
    first_beat  = '0;
    second_beat = '0;
    if (fetch_valid[2]) begin
      first_write      = 1'b1;
      second_write     = (fetch_sides[2] == 2'b11);
      first_beat.book  = fetch_book[2];
      first_beat.side  = !fetch_sides[2][0];
      first_beat.word  = fetch_out[!fetch_sides[2][0]];
      second_beat      = first_beat;
      second_beat.side = 1'b1;
      second_beat.word = fetch_out[1];
    end else begin
      first_write       = go_direct;
      second_write      = go_direct && (fresh_sides == 2'b11);
      first_beat.direct = 1'b1;
      first_beat.book   = view.book;
      first_beat.side   = !fresh_sides[0];
      first_beat.word   = write_word[!fresh_sides[0]];
      second_beat       = first_beat;
      second_beat.side  = 1'b1;
      second_beat.word  = write_word[1];
    end
  end

  gob_conflate_beatq #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_first (first_write),
      .data_first  (first_beat),
      .write_second(second_write),
      .data_second (second_beat),
      .read        (dequeue),
      .head        (queue_head),
      .count       (queue_count),
      .held        (queue_held),
      .entries     (queue_entries),
      .patch       (queue_patch),
      .patch_data  (queue_patch_data)
  );

  for (genvar index = 0; index < QUEUE_DEPTH; index++) begin : g_queue_beat
    assign queue_beat[index] = out_beat_t'(queue_entries[index]);
  end

  // Format the head beat in S13
  // A flagged update of the same side taken in the format cycle clears the flag first, so an
  // update formatted right behind it carries only a gap found since.
  assign format_cleared = gap_clear && out_book == head_beat.book && out_side == head_beat.side;

  assign head_beat = out_beat_t'(queue_head);
  assign dequeue = (queue_count != '0) && (!out_valid || m_axis_tready);

  always_comb begin
    formatted                  = '0;
    formatted.locate           = head_beat.word.locate;
    formatted.book[BOOK_W-1:0] = head_beat.book;
    formatted.side             = head_beat.side;
    formatted.state            = head_beat.word.state;
    formatted.gap              = gap_pending[head_beat.book][head_beat.side] && !format_cleared;
    formatted.nlevels          = head_beat.word.view.nlevels;
    formatted.msg_seq          = msg_count;
    formatted.seq              = head_beat.word.seq;
    formatted.timestamp        = head_beat.word.timestamp;
    formatted.best_price       = head_beat.word.view.best_price;
    formatted.best_qty         = head_beat.word.view.best_qty;
    formatted.best_count       = head_beat.word.view.best_count;
    formatted.depth            = head_beat.word.view.depth;
  end

  // A gap may have lost an event of any book, so it flags every side
  assign gap_set   = book.gap;
  assign out_taken = m_axis_tvalid && m_axis_tready;

  // Note a gap found since the update at the output was formatted. One update waits there at a
  // time, so this bit stands for a gap count captured at the format and compared at acceptance.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_moved <= 1'b0;
    end else if (gap_set) begin
      gap_moved <= 1'b1;
    end else if (dequeue) begin
      gap_moved <= 1'b0;
    end
  end

  // Clear a side's flag once an update carrying it is taken with no gap found since its format.
  // A set in the same cycle wins.
  assign gap_clear = out_taken && out_gap && !gap_moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_pending <= '0;
    end else if (gap_set) begin
      gap_pending <= '1;
    end else if (gap_clear) begin
      gap_pending[out_book][out_side] <= 1'b0;
    end
  end

  // Beat register at S14
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_direct <= 1'b0;
      out_book   <= '0;
      out_side   <= 1'b0;
      out_gap    <= 1'b0;
    end else if (dequeue) begin
      out_valid  <= 1'b1;
      out_direct <= head_beat.direct;
      out_book   <= head_beat.book;
      out_side   <= head_beat.side;
      out_gap    <= formatted.gap;
    end else if (m_axis_tready) begin
      out_valid <= 1'b0;
    end
  end

  // Count formatted beats a cycle late, so the message sequence does not wait on m_axis_tready.
  // Synthesis otherwise folds the late dequeue into the carry of the increment.
  assign msg_count = msg_base + 32'(dequeued);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_base <= '0;
      dequeued <= 1'b0;
    end else begin
      msg_base <= msg_count;
      dequeued <= dequeue;
    end
  end

  // Offer nothing in the first reset cycle either, so no beat is taken while in reset
  assign m_axis_tvalid = out_valid && rst_n;

  always_ff @(posedge clk) begin
    if (dequeue) begin
      m_axis_tdata <= formatted;
    end
  end

  assign m_axis_tlast = 1'b1;

  // Counter pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.upd_sent      <= 1'b0;
      stat.upd_direct    <= 1'b0;
      stat.upd_conflated <= 1'b0;
    end else begin
      stat.upd_sent      <= m_axis_tvalid && m_axis_tready;
      stat.upd_direct    <= m_axis_tvalid && m_axis_tready && out_direct;
      stat.upd_conflated <= conflated;
    end
  end

  // No RAM here needs an initialization walk, since a store word is read only after it is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

endmodule
