// Far pull request queue

module gob_rc_pull_queue
  import gob_pkg::*;
  import gob_recenter_pkg::*;
#(
    localparam int unsigned Q_W     = $clog2(PULL_QUEUE),
    localparam int unsigned Q_CNT_W = Q_W + 1
) (
    input logic            clk,
    input logic            rst_n,
          gob_pipe_if.unit pipe,

    // Requests and held views from the side stage at S12
    input logic                pull_req,
    input logic [  BOOK_W-1:0] pull_book,
    input logic                pull_side,
    input logic [OFFSET_W-1:0] pull_from,
    input logic                pull_wait,
    input logic                pull_second_req,
    input logic [OFFSET_W-1:0] pull_second_from,
    input logic [         1:0] pull_published,

    // Books claimed by the recentering engines
    input logic [       1:0] rc_claimed,
    input logic [BOOK_W-1:0] rc_book   [2],

    // Scan of the head: done with it, renewed by its merge, idle, and the merge slot in S11
    input logic pop,
    input logic restart,
    input logic idle,
    input logic merge_s11,

    // Head entry and the requests that meet it
    output logic [  BOOK_W-1:0] head_book,
    output logic                head_side,
    output logic [OFFSET_W-1:0] head_from,
    output logic [  BOOK_W-1:0] active_book,
    output logic                active_side,
    output logic [ Q_CNT_W-1:0] count,
    output logic                cleared,
    output logic                merge_cleared,
    output logic                head_claimed,
    output logic                head_hit,
    output logic [OFFSET_W-1:0] head_hit_from,

    // Header of the merge
    output logic                merge_held,
    output logic [LOCATE_W-1:0] merge_locate,
    output logic [   SEQ_W-1:0] merge_seq,
    output logic [    TS_W-1:0] merge_timestamp,

    // Park queues whose CLEAR waits for a held view of its book
    output logic [PARK_QUEUES-1:0] clear_hold
);

  logic                          req_valid;
  logic         [    BOOK_W-1:0] req_book;
  logic                          req_side;
  logic         [  OFFSET_W-1:0] req_from;
  logic                          req_wait;
  logic                          second_valid;
  logic         [  OFFSET_W-1:0] second_from;
  logic         [           1:0] published;
  logic         [           1:0] ahead_book;
  logic         [           1:0] ahead_hit;
  logic         [           1:0] ahead_clear;
  logic                          ahead_event;
  logic                          next_event;
  logic                          next_side;
  logic                          next_named;
  logic                          ahead_held;
  logic                          ahead_shown;
  logic                          ahead_take;
  pull_header_t                  ahead_header;
  logic                          entry_held;
  logic                          entry_shown;
  logic                          entry_take;
  logic                          queue_held;
  pull_entry_t                   queue          [PULL_QUEUE];
  pull_entry_t                   active;
  logic         [PULL_QUEUE-1:0] queued;
  logic         [       Q_W-1:0] head;
  logic         [       Q_W-1:0] tail;
  logic         [       Q_W-1:0] step_head;
  logic                          queue_write;
  logic         [    BOOK_W-1:0] written_book;
  logic                          written_side;
  logic         [    BOOK_W-1:0] stay_book;
  logic                          stay_side;
  logic         [    BOOK_W-1:0] step_book;
  logic                          step_side;
  logic                          event_in;
  logic                          event_both;
  logic                          event_side;
  logic                          event_named;
  logic         [PULL_QUEUE-1:0] event_hit;
  logic                          req_dup;
  logic         [PULL_QUEUE-1:0] req_hit;
  logic                          second_dup;
  logic         [PULL_QUEUE-1:0] second_hit;
  logic         [PULL_QUEUE-1:0] published_hit;
  logic                          move_published;
  logic                          push;
  logic                          push_second;
  logic                          backlog_first;
  logic                          backlog_second;
  logic                          backlog_empty;
  logic                          room_second;
  logic         [       Q_W-1:0] second_slot;
  logic                          move;
  logic                          clear_in;
  pull_header_t                  slot_header;
  logic                          backlog_push;
  pull_held_t                    backlog_entry;
  logic                          backlog_valid;
  pull_held_t                    backlog_head;
  logic                          move_first;
  logic                          move_second;
  logic                          move_held;
  logic                          head_touched;
  logic                          rotate;
  logic         [  LOCATE_W-1:0] last_locate;
  logic         [     SEQ_W-1:0] last_seq;
  logic         [      TS_W-1:0] last_timestamp;
  logic                          last_ahead;
  pull_header_t                  last_near;
  pull_header_t                  last_queued;
  pull_header_t                  queue_header;

  // Classify a slot for the headers of the queue. An event with an unknown order or type names
  // no side, and the second slot of a rejected REPLACE repeats its first. A CLEAR is an event of
  // neither side, because the held views that it meets belong to the events before it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_event(input gob_slot_t slot);
    return slot.valid && slot.tracked && (slot.kind == SLOT_EVENT || slot.kind == SLOT_REPLACE_ADD)
        && !(slot.kind == SLOT_EVENT && slot.evt.etype == EV_CLEAR);
  endfunction

  function automatic logic is_both(input gob_slot_t slot);
    return slot.evt.etype == EV_LIVE;
  endfunction

  function automatic logic side_of_event(input gob_slot_t slot);
    return (slot.kind == SLOT_EVENT && slot.evt.etype == EV_ADD) ? slot.evt.side : slot.side;
  endfunction

  function automatic logic names_side(input gob_slot_t slot);
    return (slot.kind == SLOT_REPLACE_ADD) ? slot.lvl_valid :
        slot.exc != EXC_UNKNOWN_ID && slot.exc != EXC_BAD_TYPE;
  endfunction

  function automatic logic is_clear(input gob_slot_t slot);
    return slot.valid && slot.tracked && !slot.parked && slot.kind == SLOT_EVENT &&
        slot.evt.etype == EV_CLEAR;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   req_tag_valid;
  logic [   PARK_Q_W-1:0] req_tag;
  logic                   merge_tag_valid;
  logic [   PARK_Q_W-1:0] merge_tag;
  logic [            1:0] flight_tag_valid;
  logic [   PARK_Q_W-1:0] flight_tag        [2];
  logic [   PARK_Q_W-1:0] clear_queue;
  logic [ PULL_QUEUE-1:0] clear_hit;
  logic                   move_clear;
  logic                   move_kept;
  logic                   backlog_tag_valid;
  logic [   PARK_Q_W-1:0] backlog_tag;
  logic [PARK_QUEUES-1:0] backlog_hold;

  // Register the side stage's requests on entry, so that no path runs from its S12 logic into
  // the queue. The queue then works on the slot in S13, and the merge header alone looks at the
  // slot in S12, which is right ahead of a merge slot in S11.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid    <= 1'b0;
      req_wait     <= 1'b0;
      second_valid <= 1'b0;
      published    <= '0;
    end else begin
      req_valid    <= pull_req;
      req_wait     <= pull_wait;
      second_valid <= pull_second_req;
      published    <= pull_published;
    end
    req_book    <= pull_book;
    req_side    <= pull_side;
    req_from    <= pull_from;
    second_from <= pull_second_from;
  end

  // Queue requests, one entry per book side. A request never joins a dropped entry of a cleared
  // book, which is on its way out, because it comes from a slot after the CLEAR and would be
  // dropped with the entry. It takes an entry of its own.
  assign event_in = is_event(pipe.s[13]);

  // Take the header of an event on the side of its ADD or of the order it names, or of an event
  // that publishes both sides
  assign event_both = is_both(pipe.s[13]);
  assign event_side = side_of_event(pipe.s[13]);
  assign event_named = names_side(pipe.s[13]);

  always_comb begin
    for (int unsigned q = 0; q < PULL_QUEUE; q++) begin
      event_hit[q] = queued[q] && event_in && pipe.s[13].book == queue[q].book &&
                     (event_both || (event_named && event_side == queue[q].side));
      req_hit[q] = req_valid && queued[q] && !queue[q].cleared && queue[q].book == req_book &&
                   queue[q].side == req_side;
      second_hit[q] = second_valid && queued[q] && !queue[q].cleared &&
                      queue[q].book == req_book && queue[q].side != req_side;
      published_hit[q] = queued[q] && queue[q].book == req_book && published[queue[q].side];
    end
    req_dup    = req_hit != '0;
    second_dup = second_hit != '0;
  end

  // Requests of the head side, which the scan compares with the offset it follows
  assign head_hit = req_hit[head] || second_hit[head];
  assign head_hit_from = req_hit[head] ? req_from : second_from;

  // Queue a request while no held one waits in the backlog, so that a book side is in at most one
  // of the two. A held request that finds no room waits there, because its view is published
  // only by the merge. Other requests are raised again by later slots.
  // A CLEAR that reaches the queue from S13 tags the held requests of its book with its park
  // queue and drops the others. A tagged request scans, merges and publishes as usual, and the
  // CLEAR waits for it. A merge slot of a dropped request, already requested, cannot be
  // withdrawn, so it carries no levels and publishes nothing.
  assign clear_in = is_clear(pipe.s[13]);
  assign clear_queue = pipe.s[13].park_queue;
  assign cleared = active.cleared || (clear_in && pipe.s[13].book == active_book && !active.held);

  always_comb begin
    for (int unsigned q = 0; q < PULL_QUEUE; q++) begin
      clear_hit[q] = queued[q] && clear_in && pipe.s[13].book == queue[q].book;
    end
  end

  // Queue the second request of a slot behind its first, in the same cycle. It is always held,
  // so without room it joins the backlog, paired with the first when that goes there too.
  assign push = req_valid && !req_dup && count != Q_CNT_W'(PULL_QUEUE) && backlog_empty;
  assign room_second = push ? count < Q_CNT_W'(PULL_QUEUE - 1) : count < Q_CNT_W'(PULL_QUEUE);
  assign push_second = second_valid && !second_dup && room_second && backlog_empty;
  assign second_slot = tail + Q_W'(push);
  assign move = backlog_valid && count != Q_CNT_W'(PULL_QUEUE);
  assign backlog_first = req_valid && req_wait && !req_dup && !push && !move_first;
  assign backlog_second = second_valid && !second_dup && !push_second && !move_second;
  assign backlog_push = backlog_first || backlog_second;
  assign active = queue[head];
  assign head_book = active.book;
  assign head_side = active.side;
  assign head_from = active.from;

  // Let a request for the side that moves in from the backlog in this cycle update the moved
  // entry, because the backlog no longer holds that side and the queue does not yet show it
  assign move_first  = move && req_valid && backlog_head.book == req_book &&
                       backlog_head.side == req_side;
  assign move_second = move && second_valid && backlog_head.book == req_book &&
                       backlog_head.side != req_side;
  assign move_held = (move_first && req_wait) || move_second;
  assign move_published = req_book == backlog_head.book && published[backlog_head.side];
  assign move_kept = move_held || !move_published;
  assign move_clear = clear_in && pipe.s[13].book == backlog_head.book;

  assign slot_header.locate = event_in ? pipe.s[13].evt.locate : last_locate;
  assign slot_header.seq = event_in ? pipe.s[13].evt.seq : last_seq;
  assign slot_header.timestamp = event_in ? pipe.s[13].evt.timestamp : last_timestamp;

  always_comb begin
    backlog_entry        = '0;
    backlog_entry.book   = req_book;
    backlog_entry.side   = backlog_first ? req_side : !req_side;
    backlog_entry.from   = backlog_first ? req_from : second_from;
    backlog_entry.header = slot_header;
  end

  // Held requests that found the queue full
  gob_rc_backlog u_backlog (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (backlog_push),
      .push_entry    (backlog_entry),
      .push_pair     (backlog_first && backlog_second),
      .pair_from     (second_from),
      .push_tag_valid(req_tag_valid),
      .push_tag      (req_tag),
      .event_valid   (event_in && (event_named || event_both)),
      .event_both    (event_both),
      .event_book    (pipe.s[13].book),
      .event_side    (event_side),
      .event_header  ({pipe.s[13].evt.locate, pipe.s[13].evt.seq, pipe.s[13].evt.timestamp}),
      .clear         (clear_in),
      .clear_book    (pipe.s[13].book),
      .clear_queue   (clear_queue),
      .shown         (published),
      .shown_book    (req_book),
      .head_valid    (backlog_valid),
      .head_out      (backlog_head),
      .head_tag_valid(backlog_tag_valid),
      .head_tag      (backlog_tag),
      .pop           (move),
      .empty         (backlog_empty),
      .hold          (backlog_hold)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      head   <= '0;
      tail   <= '0;
      count  <= '0;
    end else begin
      if (push || move) begin
        queued[tail] <= 1'b1;
      end
      if (push_second) begin
        queued[second_slot] <= 1'b1;
      end
      tail <= tail + Q_W'(push || move) + Q_W'(push_second) + Q_W'(rotate);
      if (pop || rotate) begin
        queued[head] <= 1'b0;
        head         <= head + 1'b1;
      end
      if (rotate) begin
        queued[tail] <= 1'b1;
      end
      count <= count + Q_CNT_W'(push || move) + Q_CNT_W'(push_second) - Q_CNT_W'(pop);
    end
  end

  // Keep the header of each queued side's latest event, and whether its view was held
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < PULL_QUEUE; q++) begin
      if (req_hit[q]) begin
        queue[q].from <= req_from;
      end
      if (clear_hit[q] && queue[q].held) begin
        queue[q].tag_valid <= 1'b1;
        queue[q].tag    <= clear_queue;
      end
      if (clear_hit[q] && !queue[q].held) begin
        queue[q].cleared <= 1'b1;
      end
      if (event_hit[q]) begin
        queue[q].locate    <= pipe.s[13].evt.locate;
        queue[q].seq       <= pipe.s[13].evt.seq;
        queue[q].timestamp <= pipe.s[13].evt.timestamp;
        if (req_wait) begin
          queue[q].held <= 1'b1;
        end
      end

      if (second_hit[q]) begin
        queue[q].from <= second_from;
      end

      // Take the slot's header for a side that it holds while leaving it alone, as a change of
      // book state does, because the held view already shows that change
      if ((req_hit[q] && req_wait) || second_hit[q]) begin
        queue[q].held      <= 1'b1;
        queue[q].locate    <= slot_header.locate;
        queue[q].seq       <= slot_header.seq;
        queue[q].timestamp <= slot_header.timestamp;
        if (req_tag_valid) begin
          queue[q].tag_valid <= 1'b1;
          queue[q].tag    <= req_tag;
        end
      end

      // Forget the hold of a side that a slot has just published itself. Its merge then
      // publishes nothing unless a later slot holds the side again.
      if (published_hit[q]) begin
        queue[q].held <= 1'b0;
      end
    end

    // Keep a renewed head queued. Its merge has just published what was held.
    if (restart) begin
      queue[head].held <= 1'b0;
    end
    if (push) begin
      queue[tail].book      <= req_book;
      queue[tail].side      <= req_side;
      queue[tail].from      <= req_from;
      queue[tail].held      <= req_wait;
      queue[tail].cleared   <= 1'b0;
      queue[tail].tag_valid <= req_tag_valid && req_wait;
      queue[tail].tag       <= req_tag;
      queue[tail].locate    <= slot_header.locate;
      queue[tail].seq       <= slot_header.seq;
      queue[tail].timestamp <= slot_header.timestamp;
    end
    if (push_second) begin
      queue[second_slot].book      <= req_book;
      queue[second_slot].side      <= !req_side;
      queue[second_slot].from      <= second_from;
      queue[second_slot].held      <= 1'b1;
      queue[second_slot].cleared   <= 1'b0;
      queue[second_slot].tag_valid <= req_tag_valid;
      queue[second_slot].tag       <= req_tag;
      queue[second_slot].locate    <= slot_header.locate;
      queue[second_slot].seq       <= slot_header.seq;
      queue[second_slot].timestamp <= slot_header.timestamp;
    end

    // Move the oldest held request in, with the header of an event in this cycle
    if (move) begin
      queue[tail].book <= backlog_head.book;
      queue[tail].side <= backlog_head.side;
      queue[tail].from <= move_first ? req_from : move_second ? second_from : backlog_head.from;
      queue[tail].held <= move_kept;
      queue[tail].cleared <= move_clear && !move_kept;
      queue[tail].tag_valid <= backlog_tag_valid || (move_held && req_tag_valid) ||
                               (move_clear && move_kept);
      queue[tail].tag <= backlog_tag_valid ? backlog_tag : move_held ? req_tag : clear_queue;
      if (move_held) begin
        queue[tail].locate    <= slot_header.locate;
        queue[tail].seq       <= slot_header.seq;
        queue[tail].timestamp <= slot_header.timestamp;
      end else if (event_in && pipe.s[13].book == backlog_head.book
          && (event_both || (event_named && event_side == backlog_head.side))) begin
        queue[tail].locate    <= pipe.s[13].evt.locate;
        queue[tail].seq       <= pipe.s[13].evt.seq;
        queue[tail].timestamp <= pipe.s[13].evt.timestamp;
      end else begin
        queue[tail].locate    <= backlog_head.header.locate;
        queue[tail].seq       <= backlog_head.header.seq;
        queue[tail].timestamp <= backlog_head.header.timestamp;
      end
    end

    // Move a head whose book is claimed to the back, as it stands
    if (rotate) begin
      queue[tail] <= active;
    end
  end

  // Keep the header of the last merge for a pull that its slot raises at S12, because an
  // engine slot carries no event header of its own. Both candidate headers are kept with the
  // choice between them, so that the side stage's late hold of the slot in S12 drives one
  // register here and not the whole header.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_ahead <= 1'b0;
    end else if (merge_s11) begin
      last_ahead <= ahead_take;
    end
    if (merge_s11) begin
      last_near   <= ahead_header;
      last_queued <= queue_header;
    end
  end

  assign last_locate    = last_ahead ? last_near.locate : last_queued.locate;
  assign last_seq       = last_ahead ? last_near.seq : last_queued.seq;
  assign last_timestamp = last_ahead ? last_near.timestamp : last_queued.timestamp;

  // Set aside the pulls of a book that a recentering engine has claimed. A scan of the book stops
  // before its merge slot is requested, because the engine's far writes would not reach its list,
  // and the entry runs again from the start once the book is released. A recenter waits only for
  // a merge slot already requested, which cannot be withdrawn, until it has passed S12.
  always_comb begin
    head_claimed = 1'b0;
    for (int unsigned e = 0; e < 2; e++) begin
      if (rc_claimed[e] && rc_book[e] == active_book) begin
        head_claimed = 1'b1;
      end
    end
  end

  // Rotate the queue past a claimed head in a cycle in which nothing else writes the queue or
  // the head entry
  assign head_touched = event_hit[head] || req_hit[head] || second_hit[head] ||
                        published_hit[head] || clear_hit[head];
  assign rotate = idle && count > Q_CNT_W'(1'b1) && head_claimed && !cleared &&
                  !queue_write && !head_touched;


  // Keep the book side of the queue head in registers for the monitor and the far port, so that
  // neither starts from the queue mux
  // The copy follows the head pointer and the write at the tail. A second write in the same cycle
  // needs two free entries, so it never lands at the next head. Both possible heads are prepared
  // and the advance picks one last, because a rotation waits for the requests of the cycle.
  assign step_head = head + 1'b1;
  assign queue_write = push || push_second || move;
  assign written_book = move ? backlog_head.book : req_book;
  assign written_side = move ? backlog_head.side : push ? req_side : !req_side;

  always_comb begin
    stay_book = active.book;
    stay_side = active.side;
    step_book = queue[step_head].book;
    step_side = queue[step_head].side;
    if (queue_write && tail == head) begin
      stay_book = written_book;
      stay_side = written_side;
    end
    if (queue_write && tail == step_head) begin
      step_book = written_book;
      step_side = written_side;
    end
  end

  always_ff @(posedge clk) begin
    active_book <= (pop || rotate) ? step_book : stay_book;
    active_side <= (pop || rotate) ? step_side : stay_side;
  end

  assign next_event = is_event(pipe.s[11]);
  assign next_side  = side_of_event(pipe.s[11]);
  assign next_named = names_side(pipe.s[11]);

  // Compare the slots ahead of a merge with the head entry from S11, a cycle before they reach
  // S12, and keep each result a second cycle for S13. The head entry cannot move while its merge
  // slot is in flight, and the merge header is read only in the slot's S11 cycle, so these
  // registers keep the compares off the header outputs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_book  <= '0;
      ahead_hit   <= '0;
      ahead_clear <= '0;
      ahead_event <= 1'b0;
    end else begin
      ahead_book[0] <= ((pipe.s[11].kind == SLOT_ENGINE) ? pipe.s[11].eng.book :
                                                           pipe.s[11].book) == active_book;
      ahead_hit[0] <= next_event && pipe.s[11].book == active_book && (is_both(
          pipe.s[11]
      ) || (next_named && next_side == active_side));
      ahead_clear[0] <= is_clear(pipe.s[11]) && pipe.s[11].book == active_book;
      ahead_event <= next_event;
      ahead_book[1] <= ahead_book[0];
      ahead_hit[1] <= ahead_hit[0];
      ahead_clear[1] <= ahead_clear[0];
    end
  end

  // Take the holds and publications of the slot in S13 from the entry register, and those of
  // the slot in S12, right ahead of the merge, from the side stage
  assign entry_held = ahead_book[1] && !active.cleared &&
      ((req_valid && req_wait && req_side == active_side) ||
       (second_valid && req_side != active_side));
  assign entry_shown = ahead_book[1] && published[active_side];
  assign ahead_held = ahead_book[0] &&
      ((pull_req && pull_wait && pull_side == active_side) ||
       (pull_second_req && pull_side != active_side));
  assign ahead_shown = ahead_book[0] && pull_published[active_side];
  // Keep a merge that holds a view when the CLEAR of its book is in S12 or S13 ahead of it, and
  // tag it with the CLEAR's park queue. The slot in S12 is then the CLEAR or a slot of another
  // book, so the registered holds decide it.
  assign queue_held = ((active.held || (ahead_hit[1] && req_wait)) && !entry_shown) || entry_held;
  assign merge_cleared = active.cleared || ((ahead_clear[1] || ahead_clear[0]) && !queue_held);
  assign merge_held = (((queue_held || (ahead_hit[0] && pull_wait)) && !ahead_shown) ||
                       ahead_held) && !merge_cleared;
  assign merge_tag_valid = active.tag_valid || ((ahead_clear[1] || ahead_clear[0]) && queue_held);
  assign merge_tag = active.tag_valid ? active.tag :
                     ahead_clear[1] ? pipe.s[13].park_queue : pipe.s[12].park_queue;

  // Carry the tag with the merge slot to S13, where a request that it raises again reaches the
  // queue and inherits it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_tag_valid <= '0;
    end else begin
      flight_tag_valid <= {flight_tag_valid[0], merge_s11 && merge_tag_valid};
    end
    flight_tag[0] <= merge_tag;
    flight_tag[1] <= flight_tag[0];
  end

  assign req_tag_valid = flight_tag_valid[1];
  assign req_tag    = flight_tag[1];

  // Hold the CLEAR of a park queue while a tagged request is queued, waits in the backlog or
  // merges. Every source is a register. The hold is high two cycles after the CLEAR is in S13,
  // once the backlog has counted its sides, and the CLEAR keeps its queue busy until then.
  always_comb begin
    for (int unsigned q = 0; q < PARK_QUEUES; q++) begin
      clear_hold[q] = backlog_hold[q];
      for (int unsigned k = 0; k < 2; k++) begin
        if (flight_tag_valid[k] && flight_tag[k] == PARK_Q_W'(q)) begin
          clear_hold[q] = 1'b1;
        end
      end
      for (int unsigned e = 0; e < PULL_QUEUE; e++) begin
        if (queued[e] && queue[e].tag_valid && queue[e].tag == PARK_Q_W'(q)) begin
          clear_hold[q] = 1'b1;
        end
      end
    end
  end

  // Take the header of the newest slot that belongs to the side or holds it
  assign entry_take = ahead_hit[1] || entry_held;
  assign ahead_take = ahead_hit[0] || ahead_held;
  assign ahead_header.locate = ahead_event ? pipe.s[12].evt.locate : last_locate;
  assign ahead_header.seq = ahead_event ? pipe.s[12].evt.seq : last_seq;
  assign ahead_header.timestamp = ahead_event ? pipe.s[12].evt.timestamp : last_timestamp;

  assign queue_header.locate = entry_take ? slot_header.locate : active.locate;
  assign queue_header.seq = entry_take ? slot_header.seq : active.seq;
  assign queue_header.timestamp = entry_take ? slot_header.timestamp : active.timestamp;

  assign merge_locate = ahead_take ? ahead_header.locate : queue_header.locate;
  assign merge_seq = ahead_take ? ahead_header.seq : queue_header.seq;
  assign merge_timestamp = ahead_take ? ahead_header.timestamp : queue_header.timestamp;

endmodule
