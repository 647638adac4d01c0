// Recentering engine

module gob_rc_engine
  import gob_pkg::*;
  import gob_recenter_pkg::*;
#(
    parameter gob_engine_e ENGINE = ENG_RECENTER0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic            [STAMP_W-1:0] now,
          gob_pipe_if.unit               pipe,

    // Work from the trigger queue
    input  logic                     start,
    input  trig_entry_t              start_entry,
    output logic                     idle,
    output logic                     busy,
    output logic        [BOOK_W-1:0] book,
    output logic                     side,
    output logic                     unread,

    // Book claim
    output logic                   claim_req,
    input  logic                   claim_gnt,
    input  logic [   PARK_Q_W-1:0] claim_queue,
    input  logic [PARK_QUEUES-1:0] quiet,
    output logic                   release_req,
    output logic [   PARK_Q_W-1:0] release_queue,
    input  logic                   release_ok,

    // Merge slot of the book requested or in flight
    input logic pull_wait,

    // Epoch lookup, valid when selected
    input logic               epoch_sel,
    input logic [EPOCH_W-1:0] epoch_in,

    // Engine slots
    output logic         slot_req,
    output gob_eng_cmd_t slot_cmd,
    input  logic         slot_gnt,

    // Level rows
    input  logic                 lvl_rvalid,
    input  logic [LVL_ROW_W-1:0] lvl_rdata,
    output logic [LVL_ROW_W-1:0] lvl_wdata,
    input  logic                 lvl_fill_valid,
    input  logic [LVL_ROW_W-1:0] lvl_fill_data,

    // Side state
    input  logic                   st_valid,
    input  bucket_t                st_win_bucket[2],
    input  logic    [BM_ROW_W-1:0] st_bitmap    [2],
    input  logic    [         1:0] st_best_valid,
    input  logic    [OFFSET_W-1:0] st_best      [2],
    input  logic    [         1:0] st_tail_valid,
    input  logic    [OFFSET_W-1:0] st_tail      [2],
    output bucket_t                wr_win_bucket,
    output logic    [BM_ROW_W-1:0] wr_bitmap,

    // Levels past the cache tail for the side_we slot
    output gob_pulled_t [PULL_LEVELS-1:0] fill_level,
    output logic        [   OFFSET_W-1:0] fill_from,

    // Far store
    gob_fareng_if.engine far,

    // Dropped evictions, held until acknowledged
    output logic stale_pending,
    input  logic stale_ack,

    // Completion
    output logic        done_jump,
    output logic [15:0] done_cycles,
    output logic        done_moved
);

  localparam int unsigned ROWS = LVL_ROWS_PER_WIN;
  localparam int unsigned PEND_W = LVL_SLOT_W + 1;
  localparam int unsigned WRITE_GAP = 9;
  localparam bit FINE_BEST = FAR_BUCKET_TICKS > BUCKET_TICKS;
  localparam int unsigned SEEK_W = FAR_SHIFT + 1;
  localparam int unsigned NEED_W = $clog2(ROWS + 1);
  localparam int unsigned CARRY_W = NEED_W + 1;

  typedef enum logic [3:0] {
    E_IDLE,
    E_CLAIM,
    E_QUIET,
    E_READ,
    E_SEEK,
    E_TARGET,
    E_PROBE,
    E_PLAN,
    E_WORK,
    E_RELEASE
  } state_e;

  typedef enum logic [2:0] {
    J_FREE,
    J_TAKE,
    J_WAIT,
    J_READY,
    J_PIPE,
    J_EVICT
  } job_state_e;

  typedef enum logic [2:0] {
    TAG_BEST,
    TAG_SEEK,
    TAG_PROBE,
    TAG_TAKE,
    TAG_INSERT
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e             kind;
    logic [JOB_W-1:0]      job;
    logic [LVL_SLOT_W-1:0] lane;
    logic [1:0]            ring;
  } tag_t;

  typedef logic [LVL_ROW_W-1:0] row_t;

  state_e                         state;
  logic         [    STAMP_W-1:0] stamp;
  logic         [   PARK_Q_W-1:0] queue;
  logic         [    EPOCH_W-1:0] epoch;
  logic                           epoch_valid;
  logic                           settled;

  // Side state and target
  logic                           side_re_sent;
  logic                           st_seen;
  logic                           best_seen;
  logic                           best_sent;
  bucket_t                        old_bucket;
  logic         [  WIN_TICKS-1:0] old_bits;
  logic                           cache_best_valid;
  logic         [   OFFSET_W-1:0] cache_best;
  logic                           cache_tail_valid;
  logic         [   OFFSET_W-1:0] cache_tail;
  logic                           far_best_found;
  logic         [            7:0] far_best_bucket;
  logic         [   OFFSET_W-1:0] far_edge;
  logic                           far_seek;
  logic         [     SEEK_W-1:0] seek_sent;
  logic         [     SEEK_W-1:0] seek_seen;
  logic                           seek_hit;
  logic         [   OFFSET_W-1:0] seek_best;
  logic                           best_valid;
  logic         [   OFFSET_W-1:0] best;
  bucket_t                        target;
  bucket_t                        target_next;
  logic                           outside;
  logic                           moved_jump;
  logic         [            3:0] moving;
  logic         [            3:0] probe_left;
  logic         [            3:0] present;
  logic         [            2:0] probes_out;
  logic         [       ROWS-1:0] work;
  logic         [       ROWS-1:0] plan_work;
  logic         [  WIN_TICKS-1:0] new_bits;
  logic                           bare_final;
  logic                           bare_sent;
  logic                           final_done;

  // Row jobs
  job_state_e                     job_state        [JOBS];
  logic         [ LVL_RROW_W-1:0] job_row          [JOBS];
  logic         [       JOBS-1:0] job_final;
  logic         [       JOBS-1:0] job_read;
  logic         [ LVL_SLOT_W-1:0] job_lane         [JOBS];
  logic         [     PEND_W-1:0] job_pend         [JOBS];
  logic         [LVL_PER_ROW-1:0] job_evict        [JOBS];
  row_t                           job_data         [JOBS];
  logic         [      JOB_W-1:0] alloc_ptr;
  logic         [      JOB_W-1:0] slot_ptr;
  logic         [      JOB_W-1:0] pipe_ptr;
  logic         [      JOB_W-1:0] pipe_order       [JOBS];
  logic         [      JOB_W-1:0] pipe_wr;
  logic         [      JOB_W-1:0] pipe_rd;
  logic         [       JOBS-1:0] job_free;
  logic                           all_free;
  logic                           looking;
  logic         [      JOB_W-1:0] look_job;
  logic                           evicting;
  logic         [      JOB_W-1:0] evict_job;
  logic         [ LVL_SLOT_W-1:0] evict_lane;
  row_t                           read_row;

  // Allocation of the next row
  logic         [ LVL_RROW_W-1:0] next_row;
  logic                           next_read;
  logic                           next_look;
  logic                           alloc;

  // Far requests
  logic                           freq_valid;
  far_req_t                       freq;
  tag_t                           freq_tag;
  logic                           freq_load;
  far_req_t                       freq_next;
  tag_t                           freq_tag_next;
  logic                           take_best;
  logic                           take_seek;
  logic                           take_probe;
  logic         [            1:0] probe_ring;
  logic                           take_level;
  logic                           take_insert;
  tag_t                           tags             [TAGS];
  logic         [      TAG_W-1:0] tag_wptr;
  logic         [      TAG_W-1:0] tag_rptr;
  logic                           drained;
  tag_t                           rsp_tag;
  logic                           room;

  // Slots
  logic                           slot_load;
  gob_eng_cmd_t                   slot_next;
  logic                           mine_s6;
  logic                           mine_s10;
  logic                           mine_s11;
  logic                           mine_s12;
  logic                           skip_slot;
  logic                           side_written;
  logic                           read_ok;

  // Release fill
  logic                           fill_walked;
  logic         [       ROWS-1:0] fill_need;
  logic         [ LVL_RROW_W-1:0] fill_row;
  logic         [     NEED_W-1:0] fill_count;
  logic         [    CARRY_W-1:0] carriers;
  logic                           fill_extra;
  logic                           final_ready;

  // Ring bucket of a ring row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] ring_of(input logic [LVL_RROW_W-1:0] row);
    return row[LVL_RROW_W-1-:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Offset of a lane of a ring row in the window starting at a bucket
  function automatic logic [OFFSET_W-1:0] lane_offset(
      input bucket_t window, input logic [LVL_RROW_W-1:0] row, input logic [LVL_SLOT_W-1:0] lane);
    logic [OFFSET_W-1:0] base;
    logic [  RING_W-1:0] ring_pos;
    logic [OFFSET_W-1:0] in_bucket;
    base      = OFFSET_W'(held_bucket(window, ring_of(row))) << BUCKET_SHIFT;
    ring_pos  = {row, lane};
    in_bucket = OFFSET_W'(ring_pos) & OFFSET_W'(BUCKET_TICKS - 1);
    return base | in_bucket;
  endfunction

  // Occupied lanes of a row
  function automatic logic [LVL_PER_ROW-1:0] occupied(input row_t row);
    logic [LVL_PER_ROW-1:0] bits;
    for (int unsigned lane = 0; lane < LVL_PER_ROW; lane++) begin
      bits[lane] = row[lane*LEVEL_W+:LEVEL_W] != '0;
    end
    return bits;
  endfunction

  // Lowest set bit of a lane mask
  function automatic logic [LVL_SLOT_W-1:0] first_lane(input logic [LVL_PER_ROW-1:0] mask);
    logic [LVL_SLOT_W-1:0] lane;
    lane = '0;
    for (int unsigned i = LVL_PER_ROW; i > 0; i--) begin
      if (mask[i-1]) begin
        lane = LVL_SLOT_W'(i - 1);
      end
    end
    return lane;
  endfunction

  function automatic logic [JOB_W-1:0] next_job(input logic [JOB_W-1:0] job);
    return (job == JOB_W'(JOBS - 1)) ? '0 : job + 1'b1;
  endfunction

  assign idle = (state == E_IDLE);
  assign busy = !idle;

  // Side state not yet read, so a trigger for the side now adds nothing
  assign unread = state == E_CLAIM || state == E_QUIET;

  // Find own slots in the pipeline
  assign mine_s6 = pipe.s[6].valid && pipe.s[6].kind == SLOT_ENGINE && pipe.s[6].engine == ENGINE;
  assign mine_s10 = pipe.s[10].valid && pipe.s[10].kind == SLOT_ENGINE && pipe.s[10].engine == ENGINE;
  assign mine_s11 = pipe.s[11].valid && pipe.s[11].kind == SLOT_ENGINE && pipe.s[11].engine == ENGINE;
  assign mine_s12 = pipe.s[12].valid && pipe.s[12].kind == SLOT_ENGINE && pipe.s[12].engine == ENGINE;

  // Hold the side read back while a side write of the book is fewer than WRITE_GAP slots ahead,
  // because the read at S4 would miss that write, and while a merge of the book is on its way
  always_comb begin
    side_written = 1'b0;
    for (int unsigned k = 1; k <= WRITE_GAP; k++) begin
      if (pipe.s[k].valid && pipe.s[k].kind == SLOT_ENGINE && pipe.s[k].eng.book == book &&
          (pipe.s[k].eng.side_we || pipe.s[k].eng.side_zero || pipe.s[k].eng.pull_merge)) begin
        side_written = 1'b1;
      end
    end
    read_ok = !side_written && !pull_wait;
  end

  // Best price from the cache, else the best far level. A window with levels and an empty cache
  // is left where it is, because its best level is not known.
  // Where a far bucket spans several window buckets, the engine looks up the offsets of the
  // nearest far bucket from its better edge until one holds a level. Otherwise the edge itself
  // lies in the bucket of the best level, which is all the placement needs.
  assign far_edge = (side == SIDE_ASK) ? OFFSET_W'(far_best_bucket) << FAR_SHIFT :
                    (OFFSET_W'(far_best_bucket) << FAR_SHIFT) | OFFSET_W'(FAR_BUCKET_TICKS - 1);
  assign far_seek = FINE_BEST && !cache_best_valid && far_best_found && old_bits == '0;

  always_comb begin
    best_valid = cache_best_valid || (far_best_found && old_bits == '0);
    if (cache_best_valid) begin
      best = cache_best;
    end else if (FINE_BEST) begin
      best = seek_best;
    end else begin
      best = far_edge;
    end
    target_next = target_of(side, old_bucket, best_valid, best);
    outside     = best_valid && outside_window(old_bucket, best);
  end

  // Ring buckets whose window bucket changes
  always_comb begin
    for (int unsigned ring = 0; ring < WIN_BUCKETS; ring++) begin
      moving[ring] = held_bucket(old_bucket, 2'(ring)) != held_bucket(target, 2'(ring));
    end
  end

  // Job summaries
  always_comb begin
    all_free  = 1'b1;
    looking   = 1'b0;
    look_job  = '0;
    evicting  = 1'b0;
    evict_job = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      job_free[j] = (job_state[j] == J_FREE);
      if (!job_free[j]) begin
        all_free = 1'b0;
      end
      if (!looking && job_state[j] == J_TAKE) begin
        looking  = 1'b1;
        look_job = JOB_W'(j);
      end
      if (!evicting && job_state[j] == J_EVICT && job_evict[j] != '0) begin
        evicting  = 1'b1;
        evict_job = JOB_W'(j);
      end
    end
    evict_lane = first_lane(job_evict[evict_job]);
  end

  // Rows that change: a bucket that leaves with levels, or one that enters with far levels
  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      plan_work[row] = moving[ring_of(LVL_RROW_W'(row))] &&
          (old_bits[row*LVL_PER_ROW+:LVL_PER_ROW] != '0 || present[ring_of(LVL_RROW_W'(row))]);
    end
  end

  // Next row of the plan, lowest first
  always_comb begin
    next_row = '0;
    for (int unsigned row = ROWS; row > 0; row--) begin
      if (work[row-1]) begin
        next_row = LVL_RROW_W'(row - 1);
      end
    end
    next_read = old_bits[{next_row, LVL_SLOT_W'(0)}+:LVL_PER_ROW] != '0;
    next_look = present[ring_of(next_row)];
    alloc     = state == E_WORK && work != '0 && job_free[alloc_ptr] && !(next_look && looking);
  end

  // Choose the next far request: planning, takes, then inserts. A take is a delete, which
  // returns the level it removes, so an entering level costs one far operation.
  always_comb begin
    probe_ring = '0;
    for (int unsigned ring = WIN_BUCKETS; ring > 0; ring--) begin
      if (probe_left[ring-1]) begin
        probe_ring = 2'(ring - 1);
      end
    end
    take_best             = state == E_READ && !best_sent;
    take_seek             = state == E_SEEK && !seek_hit && !seek_sent[SEEK_W-1];
    take_probe            = state == E_PROBE && probe_left != '0 && moving[probe_ring];
    take_level            = looking;
    take_insert           = evicting;
    freq_next             = '0;
    freq_tag_next         = '0;
    freq_next.toward_high = 1'b1;
    if (take_best) begin
      freq_next.op          = FAR_NEAREST;
      freq_next.offset      = (side == SIDE_ASK) ? '0 : '1;
      freq_next.toward_high = (side == SIDE_ASK);
      freq_tag_next.kind    = TAG_BEST;
    end else if (take_seek) begin
      freq_next.op = FAR_LOOKUP;
      freq_next.offset   = (side == SIDE_ASK) ? far_edge + OFFSET_W'(seek_sent) :
                                                far_edge - OFFSET_W'(seek_sent);
      freq_tag_next.kind = TAG_SEEK;
    end else if (take_probe) begin
      freq_next.op       = FAR_NEAREST;
      freq_next.offset   = OFFSET_W'(held_bucket(target, probe_ring)) << BUCKET_SHIFT;
      freq_tag_next.kind = TAG_PROBE;
      freq_tag_next.ring = probe_ring;
    end else if (take_level) begin
      freq_next.op       = FAR_DELETE;
      freq_next.offset   = lane_offset(target, job_row[look_job], job_lane[look_job]);
      freq_tag_next.kind = TAG_TAKE;
      freq_tag_next.job  = look_job;
      freq_tag_next.lane = job_lane[look_job];
    end else begin
      freq_next.op       = FAR_INSERT;
      freq_next.offset   = lane_offset(old_bucket, job_row[evict_job], evict_lane);
      freq_next.level    = job_data[evict_job][32'(evict_lane)*LEVEL_W+:LEVEL_W];
      freq_tag_next.kind = TAG_INSERT;
    end
  end

  assign freq_load = (!freq_valid || far.gnt) && room && epoch_valid &&
                     (take_best || take_seek || take_probe || take_level || take_insert);

  assign far.req = freq_valid;
  assign far.op = freq.op;
  assign far.book = book;
  assign far.side = side;
  assign far.epoch = epoch;
  assign far.offset = freq.offset;
  assign far.level = freq.level;
  assign far.toward_high = freq.toward_high;

  always_ff @(posedge clk) begin
    if (freq_load) begin
      freq     <= freq_next;
      freq_tag <= freq_tag_next;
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

  assign rsp_tag = tags[tag_rptr];

  always_ff @(posedge clk) begin
    if (freq_valid && far.gnt) begin
      tags[tag_wptr] <= freq_tag;
    end
  end

  // Choose the next slot
  assign skip_slot = job_state[slot_ptr] == J_READY && !job_read[slot_ptr] && occupied(
      job_data[slot_ptr]
  ) == '0 && !job_final[slot_ptr];

  // Rows that can still carry a fill read: the planned rows and the jobs not yet in a slot
  always_comb begin
    carriers = CARRY_W'(unsigned'($countones(work)));
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (job_state[j] == J_TAKE || job_state[j] == J_WAIT || job_state[j] == J_READY) begin
        carriers = carriers + 1'b1;
      end
    end
  end

  // Send a slot with a fill read alone when the rows left cannot carry the reads left, the slot
  // with side_we included, because that slot must find the whole list in place
  assign fill_extra  = fill_need != '0 && {1'b0, fill_count} + CARRY_W'(!bare_final) > carriers;

  assign final_ready = fill_walked && fill_need == '0;

  always_comb begin
    slot_next      = '0;
    slot_next.book = book;
    slot_next.side = side;
    slot_load      = 1'b0;
    if (!slot_req || slot_gnt) begin
      if (state == E_READ && !side_re_sent && epoch_valid) begin
        slot_next.side_re = 1'b1;
        slot_load         = 1'b1;
      end else if (state == E_WORK && fill_walked) begin
        if (bare_final && !bare_sent && final_ready) begin
          slot_next.side_we = 1'b1;
          slot_load         = 1'b1;
        end else if (job_state[slot_ptr] == J_READY && !skip_slot &&
                     (!job_final[slot_ptr] || final_ready)) begin
          slot_next.lvl_re  = job_read[slot_ptr];
          slot_next.rrow    = job_row[slot_ptr];
          slot_next.lvl_we  = 1'b1;
          slot_next.wrow    = job_row[slot_ptr];
          slot_next.side_we = job_final[slot_ptr];
          slot_load         = 1'b1;
        end else if (fill_extra) begin
          slot_next.fill_re = 1'b1;
          slot_load         = 1'b1;
        end
      end
    end

    // Let every row slot carry the next fill read
    slot_next.fill_row = fill_row;
    if (slot_next.lvl_we) begin
      slot_next.fill_re = fill_need != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_req <= 1'b0;
    end else if (slot_load) begin
      slot_req <= 1'b1;
    end else if (slot_gnt) begin
      slot_req <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      slot_cmd <= slot_next;
    end
  end

  // Drive the row of the slot in s[11]. Rows reach S11 in slot order, which skipped jobs
  // leave, so the order is kept apart from the job ring.
  assign pipe_ptr  = pipe_order[pipe_rd];
  assign lvl_wdata = job_data[pipe_ptr];

  always_ff @(posedge clk) begin
    if (slot_load && slot_next.lvl_we) begin
      pipe_order[pipe_wr] <= slot_ptr;
    end
  end

  // Hold the old row for one stage
  always_ff @(posedge clk) begin
    if (mine_s10 && pipe.s[10].eng.lvl_re && lvl_rvalid) begin
      read_row <= lvl_rdata;
    end
  end

  // Window and bitmap written at S12, with the word summary above the ring bits
  assign wr_win_bucket = target;

  always_comb begin
    wr_bitmap                = '0;
    wr_bitmap[WIN_TICKS-1:0] = new_bits;
    for (int unsigned word = 0; word < BM_WORDS; word++) begin
      wr_bitmap[BM_WORDS*BM_WORD_W+word] = new_bits[word*BM_WORD_W+:BM_WORD_W] != '0;
    end
  end

  // Engine control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= E_IDLE;
      settled        <= 1'b0;
      epoch_valid    <= 1'b0;
      side_re_sent   <= 1'b0;
      st_seen        <= 1'b0;
      best_seen      <= 1'b0;
      best_sent      <= 1'b0;
      probe_left     <= '0;
      probes_out     <= '0;
      work           <= '0;
      bare_final     <= 1'b0;
      bare_sent      <= 1'b0;
      final_done     <= 1'b0;
      alloc_ptr      <= '0;
      slot_ptr       <= '0;
      pipe_wr        <= '0;
      pipe_rd        <= '0;
      stale_pending  <= 1'b0;
      far_best_found <= 1'b0;
      seek_sent      <= '0;
      seek_seen      <= '0;
      seek_hit       <= 1'b0;
      for (int unsigned j = 0; j < JOBS; j++) begin
        job_state[j] <= J_FREE;
        job_evict[j] <= '0;
      end
    end else begin
      case (state)
        E_IDLE: begin
          if (start) begin
            state          <= E_CLAIM;
            epoch_valid    <= 1'b0;
            side_re_sent   <= 1'b0;
            st_seen        <= 1'b0;
            best_seen      <= 1'b0;
            best_sent      <= 1'b0;
            bare_final     <= 1'b0;
            bare_sent      <= 1'b0;
            final_done     <= 1'b0;
            far_best_found <= 1'b0;
            alloc_ptr      <= '0;
            slot_ptr       <= '0;
            pipe_wr        <= '0;
            pipe_rd        <= '0;
          end
        end
        E_CLAIM: begin
          settled <= 1'b0;
          if (claim_gnt) begin
            state <= E_QUIET;
          end
        end
        // Take quiet from the second cycle after the grant, so that a slot which passed S3 in
        // the grant cycle is counted even where quiet is registered
        E_QUIET: begin
          settled <= 1'b1;
          if (epoch_sel) begin
            epoch_valid <= 1'b1;
          end
          if (quiet[queue] && epoch_valid && settled && read_ok) begin
            state <= E_READ;
          end
        end
        E_READ: begin
          if (st_seen && best_seen) begin
            state <= far_seek ? E_SEEK : E_TARGET;
          end
        end
        E_SEEK: begin
          if ((seek_hit || seek_sent[SEEK_W-1]) && drained) begin
            state <= E_TARGET;
          end
        end
        E_TARGET: begin
          if (target_next == old_bucket) begin
            state <= E_RELEASE;
          end else begin
            state      <= E_PROBE;
            probe_left <= '1;
          end
        end
        E_PROBE: begin
          if (probe_left == '0 && probes_out == '0) begin
            state <= E_PLAN;
          end
        end
        E_PLAN: begin
          state      <= E_WORK;
          bare_final <= plan_work == '0;
        end
        // Release only when every insert is answered, because a replayed slot must find each
        // evicted level in the far store
        E_WORK: begin
          if (work == '0 && all_free && final_done && drained && !slot_req && !stale_pending) begin
            state <= E_RELEASE;
          end
        end
        E_RELEASE: begin
          if (release_ok) begin
            state <= E_IDLE;
          end
        end
        default: state <= E_IDLE;
      endcase

      // Planning requests
      if (slot_load && slot_next.side_re) begin
        side_re_sent <= 1'b1;
      end
      if (slot_load && slot_next.side_we && !slot_next.lvl_we) begin
        bare_sent <= 1'b1;
      end
      if (freq_load && take_best) begin
        best_sent <= 1'b1;
      end

      // Best far level of the nearest far bucket, the first lookup that hits
      if (state == E_READ) begin
        seek_sent <= '0;
        seek_seen <= '0;
        seek_hit  <= 1'b0;
      end else begin
        if (freq_load && take_seek) begin
          seek_sent <= seek_sent + 1'b1;
        end
        if (far.rsp_valid && rsp_tag.kind == TAG_SEEK && !seek_hit) begin
          seek_seen <= seek_seen + 1'b1;
          seek_hit  <= far.rsp_hit;
        end
      end
      if (state == E_PROBE && probe_left != '0 && !moving[probe_ring]) begin
        probe_left[probe_ring] <= 1'b0;
      end else if (freq_load && take_probe) begin
        probe_left[probe_ring] <= 1'b0;
      end
      probes_out <= probes_out + 3'(freq_load && take_probe) -
                    3'(far.rsp_valid && rsp_tag.kind == TAG_PROBE);
      if (mine_s6 && pipe.s[6].eng.side_re && st_valid) begin
        st_seen <= 1'b1;
      end
      if (far.rsp_valid && rsp_tag.kind == TAG_BEST) begin
        best_seen      <= 1'b1;
        far_best_found <= far.rsp_found;
      end
      if (mine_s12 && pipe.s[12].eng.side_we) begin
        final_done <= 1'b1;
      end

      // Dropped evictions
      if (far.rsp_valid && rsp_tag.kind == TAG_INSERT && far.rsp_full) begin
        stale_pending <= 1'b1;
      end else if (stale_ack) begin
        stale_pending <= 1'b0;
      end

      // Plan the rows once every entering bucket is probed
      if (state == E_PLAN) begin
        work <= plan_work;
      end
      if (alloc) begin
        work[next_row] <= 1'b0;
        alloc_ptr      <= next_job(alloc_ptr);
      end

      // Job steps
      for (int unsigned j = 0; j < JOBS; j++) begin
        case (job_state[j])
          J_TAKE: begin
            if (freq_load && take_level && look_job == JOB_W'(j) &&
                job_lane[j] == LVL_SLOT_W'(LVL_PER_ROW - 1)) begin
              job_state[j] <= J_WAIT;
            end
          end
          J_WAIT: begin
            if (job_pend[j] == '0) begin
              job_state[j] <= J_READY;
            end
          end
          J_READY: begin
            if (slot_ptr == JOB_W'(j) && (slot_load && !slot_next.side_re && slot_next.lvl_we)) begin
              job_state[j] <= J_PIPE;
            end else if (slot_ptr == JOB_W'(j) && skip_slot) begin
              job_state[j] <= J_FREE;
            end
          end
          J_PIPE: begin
            if (pipe_ptr == JOB_W'(j) && mine_s11 && pipe.s[11].eng.lvl_we) begin
              job_state[j] <= J_EVICT;
              job_evict[j] <= job_read[j] ? occupied(read_row) : '0;
            end
          end
          J_EVICT: begin
            if (job_evict[j] == '0) begin
              job_state[j] <= J_FREE;
            end
          end
          J_FREE:  ;
          default: ;
        endcase
        if (freq_load && take_insert && !take_level && evict_job == JOB_W'(j)) begin
          job_evict[j][evict_lane] <= 1'b0;
        end
      end
      if (alloc) begin
        job_state[alloc_ptr] <= next_look ? J_TAKE : J_READY;
      end
      if (state == E_WORK && job_state[slot_ptr] == J_READY &&
          (skip_slot || (slot_load && slot_next.lvl_we))) begin
        slot_ptr <= next_job(slot_ptr);
      end
      if (slot_load && slot_next.lvl_we) begin
        pipe_wr <= next_job(pipe_wr);
      end
      if (mine_s11 && pipe.s[11].eng.lvl_we) begin
        pipe_rd <= next_job(pipe_rd);
      end
    end
  end

  // Run data
  always_ff @(posedge clk) begin
    if (state == E_IDLE && start) begin
      book  <= start_entry.book;
      side  <= start_entry.side;
      stamp <= start_entry.stamp;
    end
    if (state == E_CLAIM && claim_gnt) begin
      queue <= claim_queue;
    end
    if (state == E_QUIET && epoch_sel) begin
      epoch <= epoch_in;
    end
    if (mine_s6 && pipe.s[6].eng.side_re && st_valid) begin
      old_bucket       <= st_win_bucket[side];
      old_bits         <= st_bitmap[side][WIN_TICKS-1:0];
      cache_best_valid <= st_best_valid[side];
      cache_best       <= st_best[side];
      cache_tail_valid <= st_tail_valid[side];
      cache_tail       <= st_tail[side];
    end
    if (far.rsp_valid && rsp_tag.kind == TAG_BEST) begin
      far_best_bucket <= far.rsp_bucket;
    end
    if (state == E_READ) begin
      seek_best <= far_edge;
    end else if (far.rsp_valid && rsp_tag.kind == TAG_SEEK && !seek_hit && far.rsp_hit) begin
      seek_best <= (side == SIDE_ASK) ? far_edge + OFFSET_W'(seek_seen) :
                                        far_edge - OFFSET_W'(seek_seen);
    end
    if (state == E_TARGET) begin
      target <= target_next;
    end
    if (far.rsp_valid && rsp_tag.kind == TAG_PROBE) begin
      present[rsp_tag.ring] <= far.rsp_found &&
          (far.rsp_bucket ==
           8'(OFFSET_W'(held_bucket(target, rsp_tag.ring)) << BUCKET_SHIFT >> FAR_SHIFT));
    end
    if (state == E_TARGET) begin
      present <= '0;
    end

    // Bitmap of the new window: keep the buckets that stay, add each pulled row
    if (state == E_PLAN) begin
      for (int unsigned ring = 0; ring < WIN_BUCKETS; ring++) begin
        new_bits[ring*BUCKET_TICKS+:BUCKET_TICKS] <=
            moving[ring] ? '0 : old_bits[ring*BUCKET_TICKS+:BUCKET_TICKS];
      end
    end
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (job_state[j] == J_WAIT && job_pend[j] == '0) begin
        new_bits[{job_row[j], LVL_SLOT_W'(0)}+:LVL_PER_ROW] <= occupied(job_data[j]);
      end
    end

    // Job data: takes fill the new row, which then carries the old row for the inserts
    if (alloc) begin
      job_row[alloc_ptr]   <= next_row;
      job_read[alloc_ptr]  <= next_read;
      job_final[alloc_ptr] <= (work & (work - 1'b1)) == '0;
      job_lane[alloc_ptr]  <= '0;
      job_pend[alloc_ptr]  <= '0;
      job_data[alloc_ptr]  <= '0;
    end
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (!(alloc && alloc_ptr == JOB_W'(j))) begin
        if (freq_load && take_level && look_job == JOB_W'(j)) begin
          job_lane[j] <= job_lane[j] + 1'b1;
        end
        job_pend[j] <= job_pend[j] + PEND_W'(freq_load && take_level && look_job == JOB_W'(j)) -
                       PEND_W'(far.rsp_valid && rsp_tag.kind == TAG_TAKE && rsp_tag.job == JOB_W'(j));
        if (far.rsp_valid && rsp_tag.kind == TAG_TAKE && rsp_tag.job == JOB_W'(j)) begin
          job_data[j][32'(rsp_tag.lane)*LEVEL_W+:LEVEL_W] <= far.rsp_hit ? far.rsp_level : '0;
        end
        if (job_state[j] == J_PIPE && pipe_ptr == JOB_W'(j) && mine_s11 && pipe.s[11].eng.lvl_we) begin
          job_data[j] <= job_read[j] ? read_row : '0;
        end
      end
    end
  end

  // Build the levels past the cache tail for the side_we slot. Rows that stay are final at the
  // claim and are read on the second level port, entering rows come from the far takes.
  gob_rc_fill u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .plan       (state == E_PLAN),
      .side       (side),
      .old_bucket (old_bucket),
      .target     (target),
      .moving     (moving),
      .old_bits   (old_bits),
      .tail_valid (cache_tail_valid),
      .tail       (cache_tail),
      .take_valid (far.rsp_valid && rsp_tag.kind == TAG_TAKE && far.rsp_hit),
      .take_offset(lane_offset(target, job_row[rsp_tag.job], rsp_tag.lane)),
      .take_level (far.rsp_level),
      .walked     (fill_walked),
      .need       (fill_need),
      .need_row   (fill_row),
      .need_count (fill_count),
      .read_sent  (slot_load && slot_next.fill_re),
      .row_valid  (mine_s10 && pipe.s[10].eng.fill_re && lvl_fill_valid),
      .row_index  (pipe.s[10].eng.fill_row),
      .row_data   (lvl_fill_data),
      .fill_level (fill_level),
      .fill_from  (fill_from)
  );

  // Release the queue, and report the move
  assign release_req   = state == E_RELEASE;
  assign release_queue = queue;
  assign claim_req     = state == E_CLAIM;
  assign done_moved    = target != old_bucket;

  // Count the wait a cycle ahead, so the report leaves from a register
  always_ff @(posedge clk) begin
    logic [STAMP_W-1:0] waited;
    waited = now + 1'b1 - stamp;
    done_cycles <= (waited > STAMP_W'(16'hFFFF)) ? 16'hFFFF : waited[15:0];
  end

  // Count a move as a jump when the best lay outside the window the engine read. The trigger's
  // own flag can be stale, because the first half of a REPLACE may empty the window and raise a
  // jump that its second half turns into a slide.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved_jump <= 1'b0;
    end else if (state == E_TARGET) begin
      moved_jump <= outside;
    end
  end

  assign done_jump = moved_jump;

endmodule
