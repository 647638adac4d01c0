// Far pull engine

module gob_rc_pull
  import gob_pkg::*;
  import gob_recenter_pkg::*;
(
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

    // Main far writes at S11
    input logic       mon_wr,
    input gob_level_t mon_level,
    input logic       mon_full,

    // Books claimed by the recentering engines, and the merges they wait for
    input  logic [       1:0] rc_claimed,
    input  logic [BOOK_W-1:0] rc_book   [2],
    output logic [       1:0] rc_wait,

    // Epoch lookup, valid when selected
    output logic [ BOOK_W-1:0] book,
    input  logic               epoch_sel,
    input  logic [EPOCH_W-1:0] epoch_in,

    // Far store
    gob_fareng_if.engine far,

    // Merge slot
    output logic                           slot_req,
    output gob_eng_cmd_t                   slot_cmd,
    input  logic                           slot_gnt,
    output gob_pulled_t  [PULL_LEVELS-1:0] merge_level,
    output logic         [   OFFSET_W-1:0] merge_from,
    output logic                           merge_held,
    output logic         [   LOCATE_W-1:0] merge_locate,
    output logic         [      SEQ_W-1:0] merge_seq,
    output logic         [       TS_W-1:0] merge_timestamp,

    // Park queues whose CLEAR waits for a held view of its book
    output logic [PARK_QUEUES-1:0] clear_hold
);

  localparam int unsigned Q_CNT_W = $clog2(PULL_QUEUE) + 1;
  localparam int unsigned USED_W = $clog2(PULL_LEVELS + 1);
  localparam int unsigned END_W = OFFSET_W + 1;
  localparam logic [OFFSET_W-1:0] RANK_LAST = '1;

  typedef enum logic [2:0] {
    P_IDLE,
    P_EPOCH,
    P_SEEK,
    P_LOOK,
    P_DRAIN,
    P_MERGE,
    P_MERGING
  } state_e;

  typedef struct packed {
    logic                lookup;
    logic [OFFSET_W-1:0] rank;
    logic                patched;
    gob_level_t          value;
  } tag_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] rank;
    gob_level_t          value;
  } level_t;

  // Request queue head
  logic        [     BOOK_W-1:0] active_book;
  logic                          active_side;
  logic        [    Q_CNT_W-1:0] count;
  logic                          head_hit;
  logic        [   OFFSET_W-1:0] head_hit_from;
  logic        [   OFFSET_W-1:0] scan_from;
  logic                          scan_side;
  logic        [   OFFSET_W-1:0] hit_rank;
  logic        [   OFFSET_W-1:0] scan_rank;
  logic                          head_closer;
  logic                          merge_asked;
  logic                          merge_now;
  logic                          renew;
  logic                          restart;
  logic                          rescan;
  logic                          again;
  logic                          pop;
  logic                          cleared;
  logic                          merge_cleared;
  logic                          lost;
  logic                          head_claimed;
  logic                          aside;
  logic                          merge_pending;
  logic        [     BOOK_W-1:0] head_book;
  logic                          head_side;
  logic        [   OFFSET_W-1:0] head_from;

  // Scan
  state_e                        state;
  logic        [    EPOCH_W-1:0] epoch;
  logic        [   OFFSET_W-1:0] first_rank;
  logic        [   OFFSET_W-1:0] cursor;
  logic                          cursor_end;
  logic        [   OFFSET_W-1:0] look_rank;
  logic        [   OFFSET_W-1:0] look_last;
  logic        [      END_W-1:0] known_end;
  logic                          capped;
  logic                          complete;
  logic                          seek_out;
  logic                          seek_dirty;
  logic        [   OFFSET_W-1:0] dirty_rank;
  logic                          dirty_hit;
  logic                          dirty_now;
  logic        [   OFFSET_W-1:0] dirty_low;
  logic                          dirty_skipped;
  logic                          seek_retry;
  logic                          seek_rsp;
  logic                          look_rsp;

  // Levels found, best first
  level_t      [PULL_LEVELS-1:0] found;
  logic        [     USED_W-1:0] used;
  level_t      [PULL_LEVELS-1:0] list;
  logic        [     USED_W-1:0] list_used;
  logic        [      END_W-1:0] list_end;
  logic        [      END_W-1:0] shift_end;
  logic        [      END_W-1:0] mon_end;
  logic        [      END_W-1:0] last_end;

  // Far requests and responses
  logic                          freq_valid;
  gob_far_op_e                   freq_op;
  logic        [   OFFSET_W-1:0] freq_rank;
  logic                          freq_load;
  logic                          take_seek;
  logic                          take_look;
  tag_t                          tags             [TAGS];
  logic        [      TAG_W-1:0] tag_wptr;
  logic        [      TAG_W-1:0] tag_rptr;
  logic                          drained;
  tag_t                          rsp_tag;
  logic                          room;
  logic        [            7:0] rsp_bucket_index;
  logic        [   OFFSET_W-1:0] rsp_bucket_rank;
  logic        [   OFFSET_W-1:0] bucket_first;

  // Main writes of the active side
  logic                          mon_hit;
  logic        [   OFFSET_W-1:0] mon_rank;
  gob_level_t                    mon_value;
  logic                          mon_known;

  logic                          mine_s11;
  logic                          merge_s11;
  logic                          merge_s12;

  function automatic logic [OFFSET_W-1:0] offset_of(input logic side,
                                                    input logic [OFFSET_W-1:0] rank);
    return rank_of(side, rank);
  endfunction


  // Compare a new offset for the head side with the one its scan follows
  assign hit_rank = rank_of(active_side, head_hit_from);
  assign scan_rank = rank_of(active_side, (state == P_EPOCH) ? head_from : scan_from);
  assign head_closer = head_hit && hit_rank < scan_rank;

  // Request queue, headers and the backlog
  gob_rc_pull_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .pipe            (pipe),
      .pull_req        (pull_req),
      .pull_book       (pull_book),
      .pull_side       (pull_side),
      .pull_from       (pull_from),
      .pull_wait       (pull_wait),
      .pull_second_req (pull_second_req),
      .pull_second_from(pull_second_from),
      .pull_published  (pull_published),
      .rc_claimed      (rc_claimed),
      .rc_book         (rc_book),
      .pop             (pop),
      .restart         (restart),
      .idle            (state == P_IDLE),
      .merge_s11       (merge_s11),
      .head_book       (head_book),
      .head_side       (head_side),
      .head_from       (head_from),
      .active_book     (active_book),
      .active_side     (active_side),
      .count           (count),
      .cleared         (cleared),
      .merge_cleared   (merge_cleared),
      .head_claimed    (head_claimed),
      .head_hit        (head_hit),
      .head_hit_from   (head_hit_from),
      .merge_held      (merge_held),
      .merge_locate    (merge_locate),
      .merge_seq       (merge_seq),
      .merge_timestamp (merge_timestamp),
      .clear_hold      (clear_hold)
  );

  // Drop the request when its book takes a new epoch, or when its CLEAR reaches the queue and it
  // holds no view
  assign lost = (epoch_sel && epoch_in != epoch) || cleared;


  assign merge_pending = (state == P_MERGE && slot_req) || state == P_MERGING;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      rc_wait[e] = (merge_s11 && pipe.s[11].eng.book == rc_book[e]) ||
                   (merge_s12 && pipe.s[12].eng.book == rc_book[e]) ||
                   (merge_pending && active_book == rc_book[e]);
    end
  end

  assign book = head_book;

  assign mine_s11 = pipe.s[11].valid && pipe.s[11].kind == SLOT_ENGINE &&
                    pipe.s[11].engine == ENG_FAR_PULL;
  assign merge_s11 = mine_s11 && pipe.s[11].eng.pull_merge;
  assign merge_s12 = pipe.s[12].valid && pipe.s[12].kind == SLOT_ENGINE &&
                     pipe.s[12].engine == ENG_FAR_PULL && pipe.s[12].eng.pull_merge;

  // Main far write on the active side
  assign mon_hit   = state != P_IDLE && state != P_EPOCH && mon_wr && pipe.s[11].valid &&
                     pipe.s[11].book == active_book && pipe.s[11].side == active_side;
  assign mon_rank = rank_of(active_side, pipe.s[11].offset);
  assign mon_value = mon_full ? '0 : mon_level;
  assign mon_known = mon_rank >= first_rank && END_W'(mon_rank) < known_end;

  // Far requests: a bucket search, then the lookups of the bucket found
  assign take_seek = state == P_SEEK && !seek_out && !capped && !cursor_end;
  assign take_look = state == P_LOOK && !capped;
  assign freq_load = (!freq_valid || far.gnt) && room && (take_seek || take_look);
  assign rsp_tag = tags[tag_rptr];

  assign far.req = freq_valid;
  assign far.op = freq_op;
  assign far.book = active_book;
  assign far.side = active_side;
  assign far.epoch = epoch;
  assign far.offset = offset_of(active_side, freq_rank);
  assign far.level = '0;
  assign far.toward_high = active_side == SIDE_ASK;

  always_ff @(posedge clk) begin
    if (freq_load) begin
      freq_op   <= take_seek ? FAR_NEAREST : FAR_LOOKUP;
      freq_rank <= take_seek ? cursor : look_rank;
    end
  end

  // Track requests in flight in grant order
  gob_rc_inflight u_inflight (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (freq_load),
      .gnt    (far.gnt),
      .rsp    (far.rsp_valid),
      .valid  (freq_valid),
      .wptr   (tag_wptr),
      .rptr   (tag_rptr),
      .room   (room),
      .drained(drained)
  );

  // Patch requests in flight with main writes until their response
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (mon_hit && tags[t].lookup && tags[t].rank == mon_rank) begin
        tags[t].patched <= 1'b1;
        tags[t].value   <= mon_value;
      end
    end
    if (freq_valid && far.gnt) begin
      tags[tag_wptr].lookup  <= freq_op == FAR_LOOKUP;
      tags[tag_wptr].rank    <= freq_rank;
      tags[tag_wptr].patched <= mon_hit && freq_rank == mon_rank;
      tags[tag_wptr].value   <= mon_value;
    end
  end

  // First rank of the bucket a search found
  // A rank lies below the first rank of a bucket when its own bucket index is lower, so only
  // 8-bit bucket compares follow the response.
  assign rsp_bucket_index = (active_side == SIDE_ASK) ? far.rsp_bucket : ~far.rsp_bucket;
  assign rsp_bucket_rank = OFFSET_W'(rsp_bucket_index) << FAR_SHIFT;
  assign bucket_first = (cursor[OFFSET_W-1:FAR_SHIFT] >= rsp_bucket_index) ? cursor :
                                                                              rsp_bucket_rank;
  assign seek_rsp = far.rsp_valid && !rsp_tag.lookup;
  assign look_rsp = far.rsp_valid && rsp_tag.lookup;

  // A search is repeated when a main write made a level in the buckets it skipped
  // Compare each dirty rank with the cursor and with the bucket found apart, to keep the
  // selects of the lower rank and of the later start off the response path. A main write
  // counts as dirty only at or past the cursor, so it meets the bucket alone.
  assign dirty_hit = mon_hit && seek_out && mon_value != '0 && mon_rank >= cursor;
  assign dirty_now = seek_dirty || dirty_hit;
  assign dirty_low = (seek_dirty && !(dirty_hit && mon_rank < dirty_rank)) ? dirty_rank : mon_rank;
  assign dirty_skipped = (seek_dirty && (dirty_rank < cursor ||
                                         dirty_rank[OFFSET_W-1:FAR_SHIFT] < rsp_bucket_index)) ||
                         (dirty_hit && mon_rank[OFFSET_W-1:FAR_SHIFT] < rsp_bucket_index);
  assign seek_retry = dirty_now && (!far.rsp_found || dirty_skipped);

  // Ends of a full list after an insert, one for each rank that can become its last
  // The increments are made before the insert position is known, because an incrementer behind
  // the shift of the list was the longest path of the monitor.
  assign shift_end = END_W'(found[PULL_LEVELS-2].rank) + 1'b1;
  assign mon_end = END_W'(mon_rank) + 1'b1;
  assign last_end = END_W'(found[PULL_LEVELS-1].rank) + 1'b1;

  // Levels found: a main write inside the known range patches them, then a lookup appends
  always_comb begin
    logic       [USED_W-1:0] position;
    logic                    present;
    gob_level_t              value;
    list      = found;
    list_used = used;
    list_end  = known_end;
    position  = '0;
    present   = 1'b0;
    for (int unsigned k = 0; k < PULL_LEVELS; k++) begin
      if (USED_W'(k) < used && found[k].rank < mon_rank) begin
        position = position + 1'b1;
      end
      if (USED_W'(k) < used && found[k].rank == mon_rank) begin
        present = 1'b1;
      end
    end
    if (mon_hit && mon_known) begin
      if (present && mon_value == '0) begin
        for (int unsigned k = 0; k + 1 < PULL_LEVELS; k++) begin
          if (USED_W'(k) >= position) begin
            list[k] = found[k+1];
          end
        end
        list_used = used - 1'b1;
      end else if (present) begin
        list[position].value = mon_value;
      end else if (mon_value != '0) begin
        for (int unsigned k = 1; k < PULL_LEVELS; k++) begin
          if (USED_W'(k) > position) begin
            list[k] = found[k-1];
          end
        end
        list[position].rank  = mon_rank;
        list[position].value = mon_value;
        if (used == USED_W'(PULL_LEVELS)) begin
          list_end = (position < USED_W'(PULL_LEVELS - 1)) ? shift_end :
                     (position == USED_W'(PULL_LEVELS - 1)) ? mon_end : last_end;
        end else begin
          list_used = used + 1'b1;
        end
      end
    end
    value = (mon_hit && mon_rank == rsp_tag.rank) ? mon_value :
            rsp_tag.patched ? rsp_tag.value :
            far.rsp_hit ? far.rsp_level : '0;
    if (look_rsp && !capped && list_used != USED_W'(PULL_LEVELS)) begin
      if (value != '0) begin
        list[list_used].rank  = rsp_tag.rank;
        list[list_used].value = value;
        list_used             = list_used + 1'b1;
      end
      list_end = END_W'(rsp_tag.rank) + 1'b1;
    end
    if (seek_rsp && !capped && !seek_retry) begin
      list_end = far.rsp_found ? END_W'(bucket_first) : END_W'(RANGE_TICKS);
    end
  end

  assign complete = capped || cursor_end;

  // Renew the head when a closer offset came after its merge slot was requested. That merge
  // keeps the offset its list follows, and the head then scans again from the new one. A
  // request of the head side in the merge's own cycle renews it whatever its offset, which keeps
  // the offset compare off the pop path.
  assign merge_asked = state == P_MERGE || state == P_MERGING;
  assign merge_now = state == P_MERGING && merge_s11;
  assign restart = merge_now && (renew || head_hit) && !cleared;

  assign pop = (merge_now && !restart) ||
               (state == P_DRAIN && !again && !aside && drained) ||
               (state == P_IDLE && count != '0 && cleared);

  // Scan control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= P_IDLE;
      seek_out   <= 1'b0;
      seek_dirty <= 1'b0;
      capped     <= 1'b0;
      cursor_end <= 1'b0;
      rescan     <= 1'b0;
      again      <= 1'b0;
      renew      <= 1'b0;
      aside      <= 1'b0;
      slot_req   <= 1'b0;
      used       <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (count != '0 && !cleared && !head_claimed) begin
            state <= P_EPOCH;
          end
        end
        P_EPOCH: begin
          if (cleared) begin
            state <= P_DRAIN;
            again <= 1'b0;
          end else if (head_claimed) begin
            state <= P_IDLE;
          end else if (epoch_sel) begin
            state <= P_SEEK;
          end
        end
        // Drop the request when its book takes a new epoch, and scan again when the cache
        // tail moved closer to the best, because the merge would then drop the whole list
        P_SEEK, P_LOOK: begin
          if (lost) begin
            state <= P_DRAIN;
            again <= 1'b0;
          end else if (head_claimed) begin
            state <= P_DRAIN;
            again <= 1'b0;
            aside <= 1'b1;
          end else if (rescan) begin
            state <= P_DRAIN;
            again <= 1'b1;
          end else if (complete && drained) begin
            state <= P_MERGE;
          end else if (state == P_SEEK && seek_rsp && !capped && !seek_retry && far.rsp_found) begin
            state <= P_LOOK;
          end else if (freq_load && take_look && look_rank == look_last) begin
            state <= P_SEEK;
          end
        end
        P_DRAIN: begin
          if (drained) begin
            state <= again ? P_EPOCH : P_IDLE;
            aside <= 1'b0;
          end
        end
        P_MERGE: begin
          if (!slot_req && head_claimed) begin
            state <= P_IDLE;
          end else if (!slot_req) begin
            slot_req <= 1'b1;
          end else if (slot_gnt) begin
            slot_req <= 1'b0;
            state    <= P_MERGING;
          end
        end
        P_MERGING: begin
          if (merge_now) begin
            state <= restart ? P_EPOCH : P_IDLE;
          end
        end
        default: state <= P_IDLE;
      endcase

      // Note a closer tail for the scan of the head entry
      if (head_closer && (state == P_EPOCH || state == P_SEEK || state == P_LOOK)) begin
        rescan <= 1'b1;
      end else if (state == P_EPOCH && epoch_sel) begin
        rescan <= 1'b0;
      end

      // Note a closer tail that may come too late for the merge. A scan that stops for it
      // forgets the note, and one that ends in the same cycle keeps it for its merge.
      if (merge_now || !(merge_asked || state == P_SEEK || state == P_LOOK)) begin
        renew <= 1'b0;
      end else if (head_closer) begin
        renew <= 1'b1;
      end

      // Start each scan empty
      if (state == P_EPOCH) begin
        used       <= '0;
        capped     <= 1'b0;
        seek_out   <= 1'b0;
        seek_dirty <= 1'b0;
        cursor_end <= head_from == rank_of(head_side, RANK_LAST);
      end else begin
        used   <= list_used;
        capped <= capped || list_used == USED_W'(PULL_LEVELS);

        // Empty a list whose book took a new epoch after its merge slot was requested, because
        // the request is held until granted
        if ((state == P_MERGE || state == P_MERGING) && lost) begin
          used <= '0;
        end
        if (freq_load && take_seek) begin
          seek_out   <= 1'b1;
          seek_dirty <= 1'b0;
        end else if (seek_rsp) begin
          seek_out   <= 1'b0;
          seek_dirty <= 1'b0;
        end else if (dirty_hit) begin
          seek_dirty <= 1'b1;
        end
        if (seek_rsp && !capped && !seek_retry && !far.rsp_found) begin
          cursor_end <= 1'b1;
        end
        if (freq_load && take_look && look_rank == look_last && look_last == RANK_LAST) begin
          cursor_end <= 1'b1;
        end
      end
    end
  end

  // Scan positions and the levels found. A pull from the best end of the range comes from an
  // empty cache, so its first rank is searched too.
  always_ff @(posedge clk) begin
    if (state == P_EPOCH) begin
      epoch <= epoch_in;
      scan_from <= head_from;
      scan_side <= head_side;
      first_rank <= (rank_of(
          head_side, head_from
      ) == '0) ? '0 : rank_of(
          head_side, head_from
      ) + 1'b1;
      cursor <= (rank_of(head_side, head_from) == '0) ? '0 : rank_of(head_side, head_from) + 1'b1;
      known_end <= '0;
    end else if ((state == P_MERGE || state == P_MERGING) && lost) begin
      known_end <= '0;
    end else begin
      found     <= list;
      known_end <= list_end;
    end
    if (dirty_hit && !seek_rsp) begin
      dirty_rank <= dirty_low;
    end
    if (seek_rsp && far.rsp_found) begin
      look_rank <= bucket_first;
      look_last <= rsp_bucket_rank | OFFSET_W'(FAR_BUCKET_TICKS - 1);
    end else if (freq_load && take_look) begin
      look_rank <= look_rank + 1'b1;
    end
    if (freq_load && take_look && look_rank == look_last) begin
      cursor <= look_last + 1'b1;
    end
  end

  // Merge slot and its levels
  // The side comes from its own copy, taken with the scan start, to keep the offsets off the
  // head copy that the monitor and the response compares use.
  always_comb begin
    slot_cmd            = '0;
    slot_cmd.book       = active_book;
    slot_cmd.side       = scan_side;
    slot_cmd.pull_merge = 1'b1;
    for (int unsigned k = 0; k < PULL_LEVELS; k++) begin
      merge_level[k].valid  = USED_W'(k) < used && !merge_cleared;
      merge_level[k].offset = offset_of(scan_side, found[k].rank);
      merge_level[k].value  = found[k].value;
    end
  end

  assign merge_from = scan_from;

endmodule
