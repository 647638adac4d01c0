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
  localparam int unsigned WRITE_GAP = 9;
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

  state_e                        state;
  logic         [   STAMP_W-1:0] stamp;
  logic         [  PARK_Q_W-1:0] queue;
  logic         [   EPOCH_W-1:0] epoch;
  logic                          epoch_valid;
  logic                          settled;

  // Side state and target
  logic                          side_re_sent;
  logic                          st_seen;
  logic                          best_seen;
  bucket_t                       old_bucket;
  logic         [ WIN_TICKS-1:0] old_bits;
  logic                          cache_tail_valid;
  logic         [  OFFSET_W-1:0] cache_tail;
  logic                          far_seek;
  logic                          seek_done;
  logic                          probe_done;
  bucket_t                       target;
  bucket_t                       target_next;
  logic                          outside;
  logic                          moved_jump;
  logic         [           3:0] moving;
  logic         [           3:0] present;
  logic                          plan_req;
  gob_far_op_e                   plan_op;
  logic         [  OFFSET_W-1:0] plan_offset;
  logic                          plan_toward_high;
  logic                          bare_final;
  logic                          bare_sent;
  logic                          final_done;

  // Row jobs
  logic                          looking;
  logic         [     JOB_W-1:0] look_job;
  logic         [LVL_SLOT_W-1:0] look_lane;
  logic         [  OFFSET_W-1:0] look_offset;
  logic                          evicting;
  logic         [  OFFSET_W-1:0] evict_offset;
  gob_level_t                    evict_level;
  logic         [  OFFSET_W-1:0] rsp_offset;
  logic                          plan_empty;
  logic                          rows_done;
  logic                          slot_ready;
  logic         [LVL_RROW_W-1:0] job_row          [JOBS];
  logic         [     JOB_W-1:0] slot_ptr;
  logic                          slot_read;
  logic                          slot_final;

  // Far requests
  logic                          freq_valid;
  far_req_t                      freq;
  tag_t                          freq_tag;
  logic                          freq_load;
  far_req_t                      freq_next;
  tag_t                          freq_tag_next;
  logic                          take_best;
  logic                          take_seek;
  logic                          take_probe;
  logic         [           1:0] probe_ring;
  logic                          take_level;
  logic                          take_insert;
  tag_t                          tags             [TAGS];
  logic         [     TAG_W-1:0] tag_wptr;
  logic         [     TAG_W-1:0] tag_rptr;
  logic                          drained;
  tag_t                          rsp_tag;
  logic                          room;

  // Slots
  logic                          slot_load;
  gob_eng_cmd_t                  slot_next;
  logic                          mine_s6;
  logic                          mine_s10;
  logic                          mine_s11;
  logic                          mine_s12;
  logic                          skip_slot;
  logic                          side_written;
  logic                          read_ok;

  // Release fill
  logic                          fill_walked;
  logic         [      ROWS-1:0] fill_need;
  logic         [LVL_RROW_W-1:0] fill_row;
  logic         [    NEED_W-1:0] fill_count;
  logic         [   CARRY_W-1:0] carriers;
  logic                          fill_extra;
  logic                          final_ready;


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


  // Choose the next far request: planning, takes, then inserts. A take is a delete, which
  // returns the level it removes, so an entering level costs one far operation.
  assign plan_req = take_best || take_seek || take_probe;

  always_comb begin
    take_level            = looking;
    take_insert           = evicting;
    freq_next             = '0;
    freq_tag_next         = '0;
    freq_next.toward_high = 1'b1;
    if (plan_req) begin
      freq_next.op          = plan_op;
      freq_next.offset      = plan_offset;
      freq_next.toward_high = plan_toward_high;
      freq_tag_next.kind    = take_best ? TAG_BEST : take_seek ? TAG_SEEK : TAG_PROBE;
      freq_tag_next.ring    = probe_ring;
    end else if (take_level) begin
      freq_next.op       = FAR_DELETE;
      freq_next.offset   = look_offset;
      freq_tag_next.kind = TAG_TAKE;
      freq_tag_next.job  = look_job;
      freq_tag_next.lane = look_lane;
    end else begin
      freq_next.op       = FAR_INSERT;
      freq_next.offset   = evict_offset;
      freq_next.level    = evict_level;
      freq_tag_next.kind = TAG_INSERT;
    end
  end

  assign freq_load = (!freq_valid || far.gnt) && room && epoch_valid &&
                     (plan_req || take_level || take_insert);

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
        end else if (slot_ready && !skip_slot && (!slot_final || final_ready)) begin
          slot_next.lvl_re  = slot_read;
          slot_next.rrow    = job_row[slot_ptr];
          slot_next.lvl_we  = 1'b1;
          slot_next.wrow    = job_row[slot_ptr];
          slot_next.side_we = slot_final;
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


  // Window written at S12
  assign wr_win_bucket = target;


  // Engine control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= E_IDLE;
      settled       <= 1'b0;
      epoch_valid   <= 1'b0;
      side_re_sent  <= 1'b0;
      bare_final    <= 1'b0;
      bare_sent     <= 1'b0;
      final_done    <= 1'b0;
      stale_pending <= 1'b0;
    end else begin
      case (state)
        E_IDLE: begin
          if (start) begin
            state        <= E_CLAIM;
            epoch_valid  <= 1'b0;
            side_re_sent <= 1'b0;
            bare_final   <= 1'b0;
            bare_sent    <= 1'b0;
            final_done   <= 1'b0;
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
          if (seek_done && drained) begin
            state <= E_TARGET;
          end
        end
        E_TARGET: begin
          state <= (target_next == old_bucket) ? E_RELEASE : E_PROBE;
        end
        E_PROBE: begin
          if (probe_done) begin
            state <= E_PLAN;
          end
        end
        E_PLAN: begin
          state      <= E_WORK;
          bare_final <= plan_empty;
        end
        // Release only when every insert is answered, because a replayed slot must find each
        // evicted level in the far store
        E_WORK: begin
          if (rows_done && final_done && drained && !slot_req && !stale_pending) begin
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
      if (mine_s12 && pipe.s[12].eng.side_we) begin
        final_done <= 1'b1;
      end

      // Dropped evictions
      if (far.rsp_valid && rsp_tag.kind == TAG_INSERT && far.rsp_full) begin
        stale_pending <= 1'b1;
      end else if (stale_ack) begin
        stale_pending <= 1'b0;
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

  end

  // Read the side, find the best price and probe the entering buckets
  gob_rc_plan u_plan (
      .clk             (clk),
      .rst_n           (rst_n),
      .side            (side),
      .start           (state == E_IDLE && start),
      .reading         (state == E_READ),
      .seeking         (state == E_SEEK),
      .choosing        (state == E_TARGET),
      .probing         (state == E_PROBE),
      .st_take         (mine_s6 && pipe.s[6].eng.side_re && st_valid),
      .st_win_bucket   (st_win_bucket),
      .st_bitmap       (st_bitmap),
      .st_best_valid   (st_best_valid),
      .st_best         (st_best),
      .st_tail_valid   (st_tail_valid),
      .st_tail         (st_tail),
      .take_best       (take_best),
      .take_seek       (take_seek),
      .take_probe      (take_probe),
      .probe_ring      (probe_ring),
      .req_op          (plan_op),
      .req_offset      (plan_offset),
      .req_toward_high (plan_toward_high),
      .req_load        (freq_load),
      .rsp_best        (far.rsp_valid && rsp_tag.kind == TAG_BEST),
      .rsp_seek        (far.rsp_valid && rsp_tag.kind == TAG_SEEK),
      .rsp_probe       (far.rsp_valid && rsp_tag.kind == TAG_PROBE),
      .rsp_ring        (rsp_tag.ring),
      .rsp_found       (far.rsp_found),
      .rsp_hit         (far.rsp_hit),
      .rsp_bucket      (far.rsp_bucket),
      .st_seen         (st_seen),
      .best_seen       (best_seen),
      .far_seek        (far_seek),
      .seek_done       (seek_done),
      .probe_done      (probe_done),
      .old_bucket      (old_bucket),
      .target          (target),
      .target_next     (target_next),
      .moving          (moving),
      .present         (present),
      .outside         (outside),
      .old_bits        (old_bits),
      .cache_tail_valid(cache_tail_valid),
      .cache_tail      (cache_tail)
  );

  // Move the rows: take entering levels, write each row, insert its old levels
  gob_rc_rows u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (state == E_IDLE && start),
      .plan        (state == E_PLAN),
      .working     (state == E_WORK),
      .old_bucket  (old_bucket),
      .target      (target),
      .moving      (moving),
      .present     (present),
      .old_bits    (old_bits),
      .plan_empty  (plan_empty),
      .rows_done   (rows_done),
      .looking     (looking),
      .look_job    (look_job),
      .look_lane   (look_lane),
      .look_offset (look_offset),
      .take_sent   (freq_load && take_level),
      .evicting    (evicting),
      .evict_offset(evict_offset),
      .evict_level (evict_level),
      .insert_sent (freq_load && take_insert && !take_level),
      .rsp_take    (far.rsp_valid && rsp_tag.kind == TAG_TAKE),
      .rsp_job     (rsp_tag.job),
      .rsp_lane    (rsp_tag.lane),
      .rsp_hit     (far.rsp_hit),
      .rsp_level   (far.rsp_level),
      .rsp_offset  (rsp_offset),
      .slot_ready  (slot_ready),
      .skip_slot   (skip_slot),
      .job_row     (job_row),
      .slot_ptr    (slot_ptr),
      .slot_read   (slot_read),
      .slot_final  (slot_final),
      .slot_taken  (slot_load && slot_next.lvl_we),
      .carriers    (carriers),
      .row_read    (mine_s10 && pipe.s[10].eng.lvl_re && lvl_rvalid),
      .lvl_rdata   (lvl_rdata),
      .row_written (mine_s11 && pipe.s[11].eng.lvl_we),
      .lvl_wdata   (lvl_wdata),
      .wr_bitmap   (wr_bitmap)
  );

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
      .take_offset(rsp_offset),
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
