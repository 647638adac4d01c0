// Row jobs of a recentering engine

module gob_rc_rows
  import gob_pkg::*;
  import gob_recenter_pkg::*;
#(
    localparam int unsigned ROWS    = LVL_ROWS_PER_WIN,
    localparam int unsigned CARRY_W = $clog2(ROWS + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // Move of the side
    input  logic                      start,
    input  logic                      plan,
    input  logic                      working,
    input  bucket_t                   old_bucket,
    input  bucket_t                   target,
    input  logic    [WIN_BUCKETS-1:0] moving,
    input  logic    [WIN_BUCKETS-1:0] present,
    input  logic    [  WIN_TICKS-1:0] old_bits,
    output logic                      plan_empty,
    output logic                      rows_done,

    // Far takes of entering offsets and inserts of leaving levels
    output logic                        looking,
    output logic       [     JOB_W-1:0] look_job,
    output logic       [LVL_SLOT_W-1:0] look_lane,
    output logic       [  OFFSET_W-1:0] look_offset,
    input  logic                        take_sent,
    output logic                        evicting,
    output logic       [  OFFSET_W-1:0] evict_offset,
    output gob_level_t                  evict_level,
    input  logic                        insert_sent,
    input  logic                        rsp_take,
    input  logic       [     JOB_W-1:0] rsp_job,
    input  logic       [LVL_SLOT_W-1:0] rsp_lane,
    input  logic                        rsp_hit,
    input  gob_level_t                  rsp_level,
    output logic       [  OFFSET_W-1:0] rsp_offset,

    // Row of the next slot, and the rows that can still carry a fill read
    output logic                  slot_ready,
    output logic                  skip_slot,
    output logic [LVL_RROW_W-1:0] job_row   [JOBS],
    output logic [     JOB_W-1:0] slot_ptr,
    output logic                  slot_read,
    output logic                  slot_final,
    input  logic                  slot_taken,
    output logic [   CARRY_W-1:0] carriers,

    // Rows read at S10 and written at S11 by the engine's slots
    input  logic                 row_read,
    input  logic [LVL_ROW_W-1:0] lvl_rdata,
    input  logic                 row_written,
    output logic [LVL_ROW_W-1:0] lvl_wdata,

    // Bitmap of the new window
    output logic [BM_ROW_W-1:0] wr_bitmap
);

  localparam int unsigned PEND_W = LVL_SLOT_W + 1;

  typedef enum logic [2:0] {
    J_FREE,
    J_TAKE,
    J_WAIT,
    J_READY,
    J_PIPE,
    J_EVICT
  } job_state_e;

  typedef logic [LVL_ROW_W-1:0] row_t;

  logic       [       ROWS-1:0] work;
  logic       [       ROWS-1:0] plan_work;
  logic       [  WIN_TICKS-1:0] new_bits;
  job_state_e                   job_state  [JOBS];
  logic       [       JOBS-1:0] job_final;
  logic       [       JOBS-1:0] job_read;
  logic       [ LVL_SLOT_W-1:0] job_lane   [JOBS];
  logic       [     PEND_W-1:0] job_pend   [JOBS];
  logic       [LVL_PER_ROW-1:0] job_evict  [JOBS];
  row_t                         job_data   [JOBS];
  logic       [      JOB_W-1:0] alloc_ptr;
  logic       [      JOB_W-1:0] pipe_ptr;
  logic       [      JOB_W-1:0] pipe_order [JOBS];
  logic       [      JOB_W-1:0] pipe_wr;
  logic       [      JOB_W-1:0] pipe_rd;
  logic       [       JOBS-1:0] job_free;
  logic                         all_free;
  logic       [      JOB_W-1:0] evict_job;
  logic       [ LVL_SLOT_W-1:0] evict_lane;
  row_t                         read_row;
  logic       [ LVL_RROW_W-1:0] next_row;
  logic                         next_read;
  logic                         next_look;
  logic                         alloc;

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
    alloc     = working && work != '0 && job_free[alloc_ptr] && !(next_look && looking);
  end

  assign plan_empty = plan_work == '0;
  assign rows_done = work == '0 && all_free;

  // Offsets of the next take and insert, and of a take answered
  assign look_lane = job_lane[look_job];
  assign look_offset = lane_offset(target, job_row[look_job], job_lane[look_job]);
  assign evict_offset = lane_offset(old_bucket, job_row[evict_job], evict_lane);
  assign evict_level = job_data[evict_job][32'(evict_lane)*LEVEL_W+:LEVEL_W];
  assign rsp_offset = lane_offset(target, job_row[rsp_job], rsp_lane);

  // Job of the next slot
  assign slot_ready = job_state[slot_ptr] == J_READY;
  assign slot_read = job_read[slot_ptr];
  assign slot_final = job_final[slot_ptr];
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

  // Drive the row of the slot in s[11]. Rows reach S11 in slot order, which skipped jobs
  // leave, so the order is kept apart from the job ring.
  assign pipe_ptr  = pipe_order[pipe_rd];
  assign lvl_wdata = job_data[pipe_ptr];

  always_ff @(posedge clk) begin
    if (slot_taken) begin
      pipe_order[pipe_wr] <= slot_ptr;
    end
  end

  // Hold the old row for one stage
  always_ff @(posedge clk) begin
    if (row_read) begin
      read_row <= lvl_rdata;
    end
  end

  // Bitmap written at S12, with the word summary above the ring bits
  always_comb begin
    wr_bitmap                = '0;
    wr_bitmap[WIN_TICKS-1:0] = new_bits;
    for (int unsigned word = 0; word < BM_WORDS; word++) begin
      wr_bitmap[BM_WORDS*BM_WORD_W+word] = new_bits[word*BM_WORD_W+:BM_WORD_W] != '0;
    end
  end

  // Plan the rows and step the jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work      <= '0;
      alloc_ptr <= '0;
      slot_ptr  <= '0;
      pipe_wr   <= '0;
      pipe_rd   <= '0;
      for (int unsigned j = 0; j < JOBS; j++) begin
        job_state[j] <= J_FREE;
        job_evict[j] <= '0;
      end
    end else begin
      if (start) begin
        alloc_ptr <= '0;
        slot_ptr  <= '0;
        pipe_wr   <= '0;
        pipe_rd   <= '0;
      end

      // Plan the rows once every entering bucket is probed
      if (plan) begin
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
            if (take_sent && look_job == JOB_W'(j) &&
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
            if (slot_ptr == JOB_W'(j) && slot_taken) begin
              job_state[j] <= J_PIPE;
            end else if (slot_ptr == JOB_W'(j) && skip_slot) begin
              job_state[j] <= J_FREE;
            end
          end
          J_PIPE: begin
            if (pipe_ptr == JOB_W'(j) && row_written) begin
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
        if (insert_sent && evict_job == JOB_W'(j)) begin
          job_evict[j][evict_lane] <= 1'b0;
        end
      end
      if (alloc) begin
        job_state[alloc_ptr] <= next_look ? J_TAKE : J_READY;
      end
      if (working && job_state[slot_ptr] == J_READY && (skip_slot || slot_taken)) begin
        slot_ptr <= next_job(slot_ptr);
      end
      if (slot_taken) begin
        pipe_wr <= next_job(pipe_wr);
      end
      if (row_written) begin
        pipe_rd <= next_job(pipe_rd);
      end
    end
  end

  // Row data
  always_ff @(posedge clk) begin
    // Bitmap of the new window: keep the buckets that stay, add each pulled row
    if (plan) begin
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
        if (take_sent && look_job == JOB_W'(j)) begin
          job_lane[j] <= job_lane[j] + 1'b1;
        end
        job_pend[j] <= job_pend[j] + PEND_W'(take_sent && look_job == JOB_W'(j)) -
                       PEND_W'(rsp_take && rsp_job == JOB_W'(j));
        if (rsp_take && rsp_job == JOB_W'(j)) begin
          job_data[j][32'(rsp_lane)*LEVEL_W+:LEVEL_W] <= rsp_hit ? rsp_level : '0;
        end
        if (job_state[j] == J_PIPE && pipe_ptr == JOB_W'(j) && row_written) begin
          job_data[j] <= job_read[j] ? read_row : '0;
        end
      end
    end
  end

endmodule
