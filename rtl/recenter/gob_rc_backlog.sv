// Held pull backlog

module gob_rc_backlog
  import gob_pkg::*;
  import gob_recenter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Held request that found the pull queue full, and the other side of its book with it
    input logic                      push,
    input pull_held_t                push_entry,
    input logic                      push_pair,
    input logic       [OFFSET_W-1:0] pair_from,

    // Park queue of a cleared book whose merge raises a held request again
    input logic                push_tag_valid,
    input logic [PARK_Q_W-1:0] push_tag,

    // Event headers at S12, of one side or of both
    input logic                      event_valid,
    input logic                      event_both,
    input logic         [BOOK_W-1:0] event_book,
    input logic                      event_side,
    input pull_header_t              event_header,

    // CLEAR of a book, which tags the waiting requests of both its sides with its park queue
    input logic                clear,
    input logic [  BOOK_W-1:0] clear_book,
    input logic [PARK_Q_W-1:0] clear_queue,

    // Sides of a book that a slot at S12 publishes itself, which cancels their held requests
    input logic [       1:0] shown,
    input logic [BOOK_W-1:0] shown_book,

    // Oldest held request, with the header of its side's latest event and its tag
    output logic                      head_valid,
    output pull_held_t                head_out,
    output logic                      head_tag_valid,
    output logic       [PARK_Q_W-1:0] head_tag,
    input  logic                      pop,
    output logic                      empty,

    // Park queues whose cleared book still has a request here
    output logic [PARK_QUEUES-1:0] hold
);

  localparam int unsigned KEYS = 2 * NUM_BOOKS;
  localparam int unsigned KEY_W = BOOK_W + 1;
  localparam int unsigned HEADER_W = $bits(pull_header_t);

  // One word per request, or per pair of held sides of one book, from one slot
  typedef struct packed {
    pull_held_t          entry;
    logic                pair;
    logic [OFFSET_W-1:0] pair_from;
  } word_t;

  // Inputs of the last cycle
  logic                          push_q;
  pull_held_t                    push_entry_q;
  logic                          push_pair_q;
  logic         [  OFFSET_W-1:0] pair_from_q;
  logic                          event_valid_q;
  logic                          event_both_q;
  logic         [    BOOK_W-1:0] event_book_q;
  logic                          event_side_q;
  pull_header_t                  event_header_q;
  logic                          clear_q;
  logic         [    BOOK_W-1:0] clear_book_q;
  logic         [  PARK_Q_W-1:0] clear_queue_q;
  logic                          push_tag_valid_q;
  logic         [  PARK_Q_W-1:0] push_tag_q;
  logic         [           1:0] shown_q;
  logic         [    BOOK_W-1:0] shown_book_q;
  logic                          head_shown;

  logic         [      KEYS-1:0] waiting;
  logic         [      KEYS-1:0] newer;
  logic         [      KEYS-1:0] cancelled;
  logic                          ready;
  logic                          discard;
  logic                          leave;
  logic         [     KEY_W-1:0] push_key;
  logic         [     KEY_W-1:0] pair_key;
  logic         [     KEY_W-1:0] head_key;
  logic                          accept_first;
  logic                          accept_pair;
  logic                          accept;
  word_t                         word_in;
  logic                          push_head;
  logic                          event_head;
  logic                          head_cancelled;
  logic                          head_cancel_now;
  logic         [           1:0] event_lanes;
  logic         [           1:0] push_lanes;
  logic         [           1:0] header_mask;
  logic         [    BOOK_W-1:0] header_book;
  pull_header_t                  header_in;
  logic                          header_head;

  logic         [    BOOK_W+1:0] stored;
  logic                          fetched;
  logic                          fifo_idle;
  word_t                         fifo_rdata;
  logic                          loaded;
  pull_held_t                    head;
  logic                          head_pair;
  logic         [  OFFSET_W-1:0] head_pair_from;
  pull_header_t                  head_origin;
  logic                          turn;

  logic                          header_asked;
  logic         [           1:0] header_reading;
  logic                          header_fresh;
  logic                          header_we;
  logic         [2*HEADER_W-1:0] header_row;
  pull_header_t                  header_rdata;


  // Register the held requests, event headers and CLEARs before they change the tables
  // They come late in the cycle from S12, and each one writes a flag of 1,024 book sides. The
  // outputs take the registered inputs into account, so the backlog acts as if it had none.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q           <= 1'b0;
      push_pair_q      <= 1'b0;
      push_tag_valid_q <= 1'b0;
      event_valid_q    <= 1'b0;
      clear_q          <= 1'b0;
      shown_q          <= '0;
    end else begin
      push_q           <= push;
      push_pair_q      <= push && push_pair;
      push_tag_valid_q <= push && push_tag_valid;
      event_valid_q    <= event_valid;
      clear_q          <= clear;
      shown_q          <= shown;
    end
  end

  always_ff @(posedge clk) begin
    push_entry_q   <= push_entry;
    pair_from_q    <= pair_from;
    event_both_q   <= event_both;
    event_book_q   <= event_book;
    event_side_q   <= event_side;
    event_header_q <= event_header;
    clear_book_q   <= clear_book;
    clear_queue_q  <= clear_queue;
    push_tag_q     <= push_tag;
    shown_book_q   <= shown_book;
  end

  assign push_key = {push_entry_q.side, push_entry_q.book};
  assign pair_key = {!push_entry_q.side, push_entry_q.book};
  assign head_key = {head.side, head.book};

  // Take a book side at most once, which bounds the backlog at its depth
  assign accept_first = push_q && !waiting[push_key];
  assign accept_pair = push_pair_q && !waiting[pair_key];
  assign accept = accept_first || accept_pair;
  assign event_head   = event_valid_q && loaded && event_book_q == head.book &&
                        (event_both_q || event_side_q == head.side);
  assign push_head = (push_q && push_key == head_key) || (push_pair_q && pair_key == head_key);

  // Store the pair, or the one side of it that does not wait yet
  always_comb begin
    word_in           = '0;
    word_in.entry     = push_entry_q;
    word_in.pair      = accept_first && accept_pair;
    word_in.pair_from = pair_from_q;
    if (!accept_first) begin
      word_in.entry.side = !push_entry_q.side;
      word_in.entry.from = pair_from_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting   <= '0;
      newer     <= '0;
      cancelled <= '0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        if (header_mask[side]) begin
          newer[{1'(side), header_book}] <= 1'b1;
        end
      end
      for (int unsigned side = 0; side < 2; side++) begin
        if (shown_q[side] && waiting[{1'(side), shown_book_q}]) begin
          cancelled[{1'(side), shown_book_q}] <= 1'b1;
        end
      end
      if (leave) begin
        waiting[head_key]   <= 1'b0;
        newer[head_key]     <= 1'b0;
        cancelled[head_key] <= 1'b0;
      end
      if (push_q && waiting[push_key]) begin
        cancelled[push_key] <= 1'b0;
      end
      if (push_pair_q && waiting[pair_key]) begin
        cancelled[pair_key] <= 1'b0;
      end
      if (accept_first) begin
        waiting[push_key]   <= 1'b1;
        newer[push_key]     <= 1'b0;
        cancelled[push_key] <= 1'b0;
      end
      if (accept_pair) begin
        waiting[pair_key]   <= 1'b1;
        newer[pair_key]     <= 1'b0;
        cancelled[pair_key] <= 1'b0;
      end
    end
  end

  // Store held requests in arrival order
  gob_rc_side_fifo #(
      .WIDTH($bits(word_t))
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .write    (accept),
      .wdata    (word_in),
      .head_full(loaded),
      .fetched  (fetched),
      .rdata    (fifo_rdata),
      .stored   (stored),
      .idle     (fifo_idle)
  );

  // Keep the header of the latest event of every waiting side. A held request for a side that
  // already waits brings one too, because a change of book state holds a side that the event
  // does not name. Event and request come from one slot, so one write of the book's row serves
  // both.
  assign header_book = event_valid_q ? event_book_q : push_entry_q.book;
  assign header_in   = event_valid_q ? event_header_q : push_entry_q.header;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      event_lanes[side] = event_valid_q && (event_both_q || event_side_q == 1'(side));
      push_lanes[side]  = (push_q && push_entry_q.side == 1'(side)) ||
                          (push_pair_q && push_entry_q.side != 1'(side));
      header_mask[side] = waiting[{1'(side), header_book}] && (event_lanes[side] || push_lanes[side]);
    end
  end

  assign header_we   = header_mask != '0;
  assign header_head = event_head || push_head;

  /* verilator lint_off PINCONNECTEMPTY */
  gob_ram_1r1w #(
      .DEPTH(NUM_BOOKS),
      .WIDTH(2 * HEADER_W),
      .LANES(2)
  ) u_header (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (loaded && !header_asked),
      .raddr (head.book),
      .rdata (header_row),
      .re2   (1'b0),
      .raddr2('0),
      .gnt2  (),
      .rdata2(),
      .we    (header_we),
      .waddr (header_book),
      .wdata ({header_in, header_in}),
      .wmask (header_mask)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign header_rdata = head.side ? header_row[HEADER_W+:HEADER_W] : header_row[HEADER_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded         <= 1'b0;
      header_asked   <= 1'b0;
      header_reading <= '0;
      header_fresh   <= 1'b0;
    end else begin
      header_reading <= {header_reading[0], loaded && !header_asked};
      if (fetched) begin
        loaded       <= 1'b1;
        header_asked <= 1'b0;
        header_fresh <= 1'b0;
      end else if (turn) begin
        header_asked <= 1'b0;
        header_fresh <= 1'b0;
      end else if (leave) begin
        loaded       <= 1'b0;
        header_asked <= 1'b0;
      end else begin
        if (loaded) begin
          header_asked <= 1'b1;
        end
        if (header_head) begin
          header_fresh <= 1'b1;
        end
      end
    end
  end

  // Turn a pair that leaves into its second side, which reads its own header
  assign turn = leave && head_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_pair <= 1'b0;
    end else if (fetched) begin
      head_pair <= fifo_rdata.pair;
    end else if (turn) begin
      head_pair <= 1'b0;
    end
  end

  // Bring the head's header up to date. The table read misses the events of the two cycles
  // after it, so those are taken straight from S12.
  always_ff @(posedge clk) begin
    if (fetched) begin
      head           <= fifo_rdata.entry;
      head_pair_from <= fifo_rdata.pair_from;
      head_origin    <= fifo_rdata.entry.header;
    end else if (turn) begin
      head.side   <= !head.side;
      head.from   <= head_pair_from;
      head.header <= head_origin;
    end else if (header_head) begin
      head.header <= header_in;
    end else if (header_reading[1] && !header_fresh && newer[head_key]) begin
      head.header <= header_rdata;
    end
  end

  // Follow the cancel flag of the head in a register, because the discard drives every flag
  // The register reads the flag one cycle after the head loads, and the head is ready no
  // sooner than three cycles after that.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_cancelled <= 1'b0;
    end else begin
      head_cancelled <= !leave && !push_head && (cancelled[head_key] || head_shown);
    end
  end

  // Drop a head whose side was published since, unless a held request came after that
  assign head_shown = shown_q[head.side] && shown_book_q == head.book;
  assign head_cancel_now = !push_head && (head_cancelled || head_shown);
  assign ready = loaded && header_asked && header_reading == '0;
  assign discard = ready && head_cancel_now;
  assign leave = pop || discard;
  assign head_valid = ready && !head_cancel_now;
  assign empty = !push_q && fifo_idle && !loaded;

  logic [     BOOK_W-1:0] hold_book     [PARK_QUEUES];
  logic [            1:0] hold_count    [PARK_QUEUES];
  logic [     BOOK_W-1:0] tag_book      [PARK_QUEUES];
  logic [PARK_QUEUES-1:0] tag_live;
  logic [PARK_QUEUES-1:0] tag_fresh;
  logic [PARK_QUEUES-1:0] tag_pushed;
  logic [PARK_QUEUES-1:0] head_match;
  logic [            1:0] clear_waiting;

  // Tag the requests of a cleared book. They stay and move on as usual, because they hold views
  // of events taken before the CLEAR. Each park queue counts the waiting sides of its book from
  // the CLEAR, or from a request that a merge of the book raises again with the tag, until none
  // is left. The count starts from the flags of both sides, so it is exact whenever it is used.
  always_comb begin
    clear_waiting[0] = waiting[{1'b0, clear_book_q}];
    clear_waiting[1] = waiting[{1'b1, clear_book_q}];
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      tag_fresh[q] = clear_q && clear_queue_q == PARK_Q_W'(q);
      tag_pushed[q] = push_tag_valid_q && push_tag_q == PARK_Q_W'(q);
      tag_book[q]   = tag_fresh[q] ? clear_book_q :
                      (hold_count[q] == '0 && tag_pushed[q]) ? push_entry_q.book : hold_book[q];
      tag_live[q] = tag_fresh[q] || tag_pushed[q] || hold_count[q] != '0;
      head_match[q] = tag_live[q] && tag_book[q] == head.book;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
        hold_count[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
        logic [1:0] count;
        if (tag_fresh[q]) begin
          count = 2'(clear_waiting[0]) + 2'(clear_waiting[1]);
        end else if (tag_pushed[q] && hold_count[q] == '0) begin
          count = 2'(waiting[push_key]) + 2'(waiting[pair_key]);
        end else begin
          count = hold_count[q];
        end
        if (tag_live[q] && tag_book[q] == push_entry_q.book) begin
          count = count + 2'(accept_first) + 2'(accept_pair);
        end
        if (leave && head_match[q]) begin
          count = count - 1'b1;
        end
        hold_count[q] <= count;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      hold_book[q] <= tag_book[q];
    end
  end

  always_comb begin
    head_tag_valid = 1'b0;
    head_tag    = '0;
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      if (head_match[q]) begin
        head_tag_valid = 1'b1;
        head_tag    = PARK_Q_W'(q);
      end
    end
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      hold[q] = hold_count[q] != '0 || tag_pushed[q];
    end
  end

  // Give the head with the header of last cycle's event or held request
  always_comb begin
    head_out = head;
    if (header_head) begin
      head_out.header = header_in;
    end
  end

endmodule
