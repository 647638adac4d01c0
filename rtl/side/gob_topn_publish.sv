// Fill, change detection, far decisions and views at S12

module gob_topn_publish
  import gob_pkg::*;
  import gob_side_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           gob_pipe_if.unit                       pipe,
           gob_bookst_if.reader                   bookst,
           gob_view_if.topn                       view,
           gob_stat_if.side                       stat,
    input  logic                                  op_s11,
    input  logic                                  eng_s11,
    input  logic                                  merge_s11,
    input  logic                                  row_s11_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_topn_row_t                         op_row_s11,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gob_tail_pos_t                         s11_tail_pos,
    input  logic                [            1:0] s11_last,
    input  gob_topn_row_t                         s11_row            [         2],
    input  gob_topn_row_t                         loop_row,
    input  logic                [   OFFSET_W-1:0] loop_tail,
    input  gob_topn_row_t                         ahead_row,
    input  logic                [      CNT_W-1:0] level_old_count,
    input  gob_level_t                            level_new,
    input  logic                                  level_refused,
    input  logic                [    PRICE_W-1:0] base_s12,
    input  gob_pulled_t         [PULL_LEVELS-1:0] rc_merge_level,
    input  logic                                  rc_merge_fill,
    input  logic                                  rc_merge_held,
    input  logic                [   LOCATE_W-1:0] rc_merge_locate,
    input  logic                [      SEQ_W-1:0] rc_merge_seq,
    input  logic                [       TS_W-1:0] rc_merge_timestamp,
    input  logic                [  WIN_POS_W-1:0] rc_wr_win_bucket,
    input  logic                [  WIN_TICKS-1:0] rc_wr_bitmap,
    input  gob_cache_entry_t                      held_next_entry    [TOPN_CACHE],
    input  logic                [     RING_W-1:0] held_next_rank     [TOPN_CACHE],
    input  logic                [     USED_W-1:0] held_next_count,
    input  logic                [WIN_BUCKETS-1:0] pre_buckets,
    input  logic                [WIN_BUCKETS-1:0] post_buckets,
    input  logic                [  WIN_TICKS-1:0] rank_bits,
    output logic                                  op_s12,
    output logic                                  row_s12,
    output logic                                  we_s12,
    output logic                                  zero_s12,
    output logic                                  merge_s12,
    output logic                [     BOOK_W-1:0] book_s12,
    output logic                                  side_s12,
    output gob_topn_row_t                         row_built_s12,
    output logic                                  fill_s12,
    output gob_topn_row_t                         row_filled_s12,
    output gob_tail_pos_t                         tail_pos_filled_s12,
    output logic                [   OFFSET_W-1:0] tail_filled_s12,
    output gob_topn_row_t                         row_out_s12,
    output logic                                  owed_s12,
    output gob_topn_row_t                         kept_row_s12       [         2],
    output logic                [    TOTAL_W-1:0] kept_total_s12     [         2],
    output gob_shown_t                            post_s12           [         2],
    output logic                [            1:0] hold_mask,
    output logic                                  trig,
    output logic                                  trig_jump,
    output logic                                  pull_req,
    output logic                                  pull_side,
    output logic                [   OFFSET_W-1:0] pull_from,
    output logic                                  pull_wait,
    output logic                                  pull_second_req,
    output logic                [   OFFSET_W-1:0] pull_second_from,
    output logic                [            1:0] pull_published
);

  localparam int unsigned SIDES = 2;

  gob_pulled_t      [PULL_LEVELS-1:0] release_level_s12;
  gob_cache_entry_t                   release_entry       [TOPN_CACHE];
  logic             [     RING_W-1:0] release_rank        [TOPN_CACHE];
  logic             [     USED_W-1:0] release_count;
  gob_tail_pos_t                      release_tail_pos;
  logic                               held_s12;
  logic             [   LOCATE_W-1:0] merge_locate_s12;
  logic             [      SEQ_W-1:0] merge_seq_s12;
  logic             [       TS_W-1:0] merge_timestamp_s12;
  logic             [   BUCKET_W-1:0] pre_win_s12;
  logic             [    TOTAL_W-1:0] pre_far_s12;
  logic             [    TOTAL_W-1:0] pre_above_s12;
  logic             [      SIDES-1:0] owed_now;
  gob_tail_pos_t                      tail_pos_s12;
  logic             [    TOTAL_W-1:0] window_levels_s12;
  gob_topn_row_t                      kept_reg_s12        [     SIDES];
  gob_shown_t                         ahead_shown;
  gob_shown_t                         kept_shown_s12      [     SIDES];
  logic             [    TOTAL_W-1:0] kept_depth_s12      [     SIDES];
  logic             [   OFFSET_W-1:0] kept_end_s12        [     SIDES];
  logic             [      SIDES-1:0] kept_last_s12;
  logic             [   OFFSET_W-1:0] kept_tail_s12       [     SIDES];
  gob_shown_t                         pre_s12;
  gob_shown_t                         kept_s12            [     SIDES];
  logic                               changed;
  logic             [            1:0] change_mask;
  logic             [            1:0] publish_pre;
  logic             [            1:0] publish_mask;
  logic             [     USED_W-1:0] kept_used_s12       [     SIDES];
  logic             [            1:0] replace_mask;
  logic                               slot_s11;
  logic                               slot_s12;
  logic                               replace_first;
  logic                               replace_second;
  logic                               release_s12;
  logic             [      CNT_W-1:0] own_old_count_s12;
  gob_level_t                         own_new_s12;
  logic                               own_refused_s12;
  logic                               carry_s12;
  gob_cache_t                         carried_cache;
  logic             [   OFFSET_W-1:0] carried_tail;
  gob_topn_row_t                      row_base_s12;
  logic             [   OFFSET_W-1:0] tail_base_s12;
  gob_tail_pos_t                      tail_pos_base_s12;
  logic             [   OFFSET_W-1:0] offset_s12;
  logic                               write_s12;
  gob_topn_row_t                      level_filled_s12;
  logic             [   OFFSET_W-1:0] level_tail_s12;
  gob_tail_pos_t                      level_tail_pos_s12;
  gob_topn_row_t                      write_filled_s12;
  logic             [   OFFSET_W-1:0] write_tail_s12;
  gob_tail_pos_t                      write_tail_pos_s12;
  logic             [     USED_W-1:0] write_added;
  logic             [     USED_W-1:0] write_used;
  logic             [   OFFSET_W-1:0] write_best;
  logic             [    TOTAL_W-1:0] write_above;
  logic             [            2:0] write_need;
  logic                               write_trig;
  logic                               write_pull;
  logic             [   OFFSET_W-1:0] write_from;
  logic                               level_trig;
  logic                               level_trig_jump;
  logic                               level_pull;
  logic                               level_pull_side;
  logic             [   OFFSET_W-1:0] level_from;
  logic             [     USED_W-1:0] pre_cached_s12;
  logic             [     USED_W-1:0] pre_reserved_s12;
  logic                               built_cut;
  logic             [     USED_W-1:0] reserved_s12;
  logic             [   OFFSET_W-1:0] built_tail;

  // Register the slot's controls for S12
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s12         <= 1'b0;
      row_s12        <= 1'b0;
      we_s12         <= 1'b0;
      zero_s12       <= 1'b0;
      merge_s12      <= 1'b0;
      release_s12    <= 1'b0;
      slot_s12       <= 1'b0;
      replace_first  <= 1'b0;
      replace_second <= 1'b0;
    end else begin
      op_s12 <= op_s11;
      row_s12 <= row_s11_op;
      we_s12 <= eng_s11 && pipe.s[11].eng.side_we;
      zero_s12 <= eng_s11 && pipe.s[11].eng.side_zero;
      merge_s12 <= merge_s11;
      release_s12 <= FAR_LEVELS && eng_s11 && pipe.s[11].eng.side_we && rc_merge_fill;
      slot_s12 <= slot_s11;
      replace_first  <= slot_s11 && pipe.s[11].kind == SLOT_EVENT
                     && pipe.s[11].evt.etype == EV_REPLACE;
      replace_second <= slot_s11 && pipe.s[11].kind == SLOT_REPLACE_ADD;
    end
  end

  // Register the slot's own fields, so that the fill and far decisions start at a flop
  assign slot_s11 = pipe.s[11].valid && pipe.s[11].tracked && pipe.s[11].kind != SLOT_ENGINE;

  always_ff @(posedge clk) begin
    release_level_s12 <= rc_merge_level;
    own_old_count_s12 <= level_old_count;
    own_new_s12       <= level_new;
    own_refused_s12   <= level_refused;
  end

  always_ff @(posedge clk) begin
    book_s12            <= slot_book(pipe.s[11]);
    offset_s12          <= pipe.s[11].offset;
    side_s12            <= slot_side(pipe.s[11]);
    pre_win_s12         <= op_row_s11.win_bucket;
    pre_far_s12         <= op_row_s11.far_levels;
    pre_above_s12       <= op_row_s11.far_above;
    pre_cached_s12      <= op_row_s11.cached_above;
    pre_reserved_s12    <= reserved_of(op_row_s11.far_above, op_row_s11.cached_above);
    tail_pos_s12        <= s11_tail_pos;
    held_s12            <= rc_merge_held;
    merge_locate_s12    <= rc_merge_locate;
    merge_seq_s12       <= rc_merge_seq;
    merge_timestamp_s12 <= rc_merge_timestamp;
  end

  // Keep both sides as the slot found them. A side that the slot right ahead wrote comes from its
  // filled row at S12, because the loop started before that fill.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_last_s12 <= '0;
    end else begin
      kept_last_s12 <= s11_last;
    end
  end

  // Prepare both sides' views a cycle ahead
  always_ff @(posedge clk) begin
    kept_reg_s12 <= s11_row;
    ahead_shown  <= shown_of_row(row_out_s12, USED_W'(TOPN_LEVELS));
    for (int unsigned side = 0; side < SIDES; side++) begin
      kept_shown_s12[side] <= shown_of_row(s11_row[side], USED_W'(TOPN_LEVELS));
      kept_depth_s12[side] <= s11_row[side].total;
      kept_end_s12[side]   <= pull_point_of(s11_row[side], 1'(side));
    end
  end

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      kept_row_s12[side]   = kept_last_s12[side] ? ahead_row : kept_reg_s12[side];
      kept_s12[side]       = kept_last_s12[side] ? ahead_shown : kept_shown_s12[side];
      kept_total_s12[side] = kept_last_s12[side] ? ahead_row.total : kept_depth_s12[side];
      kept_tail_s12[side]  = kept_end_s12[side];
      if (kept_last_s12[side]) begin
        kept_tail_s12[side] = pull_point_of(ahead_row, 1'(side));
      end
    end
  end

  assign pre_s12 = kept_s12[side_s12];

  // Count the far levels from the new bitmap
  assign window_levels_s12 = TOTAL_W'(unsigned'($countones(rc_wr_bitmap)));
  // Cut a window write with places reserved back to the cached far levels above the old window,
  // the tail that the engine read. The write clears far_above, so the old window part would
  // otherwise follow them with the uncached levels of the reserved places missing.
  assign reserved_s12 = reserved_of(loop_row.far_above, loop_row.cached_above);
  assign built_cut = we_s12 && reserved_s12 != '0;
  assign built_tail = built_cut ? pull_point_of(loop_row, side_s12) : loop_tail;

  // Apply an engine's window write or clear
  always_comb begin
    row_built_s12 = loop_row;
    if (we_s12) begin
      row_built_s12.win_bucket   = rc_wr_win_bucket;
      row_built_s12.far_levels   = loop_row.total - window_levels_s12;
      row_built_s12.far_above    = '0;
      row_built_s12.cached_above = '0;
    end
    if (built_cut) begin
      row_built_s12.cache.used = loop_row.cached_above;
    end
    if (zero_s12) begin
      row_built_s12 = '0;
    end
  end

  // Take the leading release levels past the tail in the new window
  always_comb begin
    logic run;
    run           = 1'b1;
    release_count = '0;
    for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
      release_entry[k] = '0;
      release_rank[k]  = '0;
      if (k < PULL_LEVELS) begin
        release_entry[k].offset = release_level_s12[k].offset;
        release_entry[k].qty = release_level_s12[k].value.qty;
        release_entry[k].count = release_level_s12[k].value.count;
        release_rank[k] = rank_of_ring(release_level_s12[k].offset[RING_W-1:0],
                                       rc_wr_win_bucket[WIN_BUCKET_W-1:0], side_s12);
        run = run && release_level_s12[k].valid && release_level_s12[k].value.count != '0
            && in_window(release_level_s12[k].offset, rc_wr_win_bucket) &&
            (row_built_s12.cache.used == '0 ||
             key_of(release_level_s12[k].offset, side_s12) > key_of(built_tail, side_s12));
        if (run) begin
          release_count = USED_W'(k + 1);
        end
      end
    end
  end

  assign release_tail_pos = pos_of(built_tail, rc_wr_win_bucket, side_s12);

  // Start a level operation or pull merge right behind a writer of its side from the writer's
  // filled cache, because the loop started before that fill. The carry repeats the operation and
  // the merge's fill of reserved places, so the longer cache holds the other. A longer filled
  // cache has window levels past the loop's tail, so a merge has appended no far level there.
  assign carry_s12 = (op_s12 || merge_s12) && kept_last_s12[side_s12]
                  && carried_cache.used > loop_row.cache.used;

  gob_topn_carry u_carry (
      .operate      (op_s12),
      .ahead        (ahead_row.cache),
      .ahead_total  (ahead_row.total),
      .cached_above (pre_cached_s12),
      .reserved     (pre_reserved_s12),
      .reserved_next(reserved_s12),
      .win_bucket   (loop_row.win_bucket),
      .side         (side_s12),
      .offset       (offset_s12),
      .old_count    (own_old_count_s12),
      .new_level    (own_new_s12),
      .refused      (own_refused_s12),
      .merge        (merge_s12),
      .merged       (loop_row.cache.entry),
      .merged_above (loop_row.cached_above),
      .cache        (carried_cache),
      .tail         (carried_tail)
  );

  always_comb begin
    row_base_s12      = loop_row;
    tail_base_s12     = loop_tail;
    tail_pos_base_s12 = tail_pos_s12;
    if (carry_s12) begin
      row_base_s12.cache = carried_cache;
      tail_base_s12      = carried_tail;
      tail_pos_base_s12  = pos_of(carried_tail, loop_row.win_bucket, side_s12);
    end
  end

  // Fill from the held rows, or from the release list for a window write. The two fills are kept
  // apart to keep the window write's port off the views.
  assign fill_s12  = (op_s12 || merge_s12) && !we_s12 && !zero_s12;
  assign write_s12 = we_s12 || zero_s12;

  gob_topn_fill u_fill (
      .enable         (fill_s12),
      .row            (row_base_s12),
      .tail           (tail_base_s12),
      .tail_pos       (tail_pos_base_s12),
      .next_entry     (held_next_entry),
      .next_rank      (held_next_rank),
      .next_count     (held_next_count),
      .row_filled     (level_filled_s12),
      .tail_filled    (level_tail_s12),
      .tail_pos_filled(level_tail_pos_s12)
  );

  gob_topn_fill u_release_fill (
      .enable         (release_s12),
      .row            (row_built_s12),
      .tail           (built_tail),
      .tail_pos       (release_s12 ? release_tail_pos : tail_pos_s12),
      .next_entry     (release_entry),
      .next_rank      (release_rank),
      .next_count     (release_count),
      .row_filled     (write_filled_s12),
      .tail_filled    (write_tail_s12),
      .tail_pos_filled(write_tail_pos_s12)
  );

  assign row_filled_s12      = write_s12 ? write_filled_s12 : level_filled_s12;
  assign tail_filled_s12     = write_s12 ? write_tail_s12 : level_tail_s12;
  assign tail_pos_filled_s12 = write_s12 ? write_tail_pos_s12 : level_tail_pos_s12;

  // Decide a window write's trigger and pull without its filled cache. The S12 bitmap is from
  // before the write, so a release fill that leaves the cache short is taken to have reached the
  // last window level.
  always_comb begin
    logic [USED_W-1:0] room;
    room = USED_W'(TOPN_CACHE) - row_built_s12.cache.used;
    write_added = '0;
    if (release_s12 && row_built_s12.cache.used < USED_W'(TOPN_CACHE)
        && (row_built_s12.cache.used == '0 || !release_tail_pos.below)) begin
      write_added = (release_count > room) ? room : release_count;
    end
  end

  assign write_used = row_built_s12.cache.used + write_added;
  assign write_best = (row_built_s12.cache.used != '0) ? row_built_s12.cache.entry[0].offset
                    : release_entry[0].offset;
  // Ask for a jump if the best level lies above the new window, which a recenter never leaves
  assign write_above = TOTAL_W'(write_used != '0 && better_than_window(
      write_best, row_built_s12.win_bucket, side_s12
  ));
  assign write_need = recenter_need(
      row_built_s12.win_bucket, row_built_s12.far_levels, write_above, post_buckets, side_s12
  );
  // Trigger again on any need left
  assign write_trig = FAR_LEVELS && we_s12 && write_need != '0;
  assign write_pull = FAR_LEVELS && release_s12 && write_used < USED_W'(TOPN_CACHE)
                   && row_built_s12.far_levels > far_count(
      row_built_s12.win_bucket, row_built_s12.cache
  );

  // Pull from the last level of the filled cache
  always_comb begin
    write_from = (side_s12 == SIDE_ASK) ? '0 : '1;
    if (write_added != '0) begin
      for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
        if (USED_W'(k + 1) == write_added) begin
          write_from = release_entry[k].offset;
        end
      end
    end else if (row_built_s12.cache.used != '0) begin
      write_from = built_tail;
    end
  end

  // Keep the owed flags in flops beside the rows. Every slot that publishes a side clears its
  // flag, also without writing that row, because a later merge would publish the side again.
  if (FAR_LEVELS) begin : g_owed
    logic [SIDES-1:0] owed_q     [NUM_BOOKS];
    logic [SIDES-1:0] owed_write;
    logic [SIDES-1:0] owed_read;
    logic [SIDES-1:0] owed_last;
    logic             owed_we;
    logic             owed_ahead;

    assign owed_we = slot_s12 || row_s12;

    always_comb begin
      for (int unsigned side = 0; side < SIDES; side++) begin
        owed_write[side] = owed_now[side];
        if (zero_s12) begin
          owed_write[side] = 1'b0;
        end else if ((op_s12 || merge_s12) && side_s12 == 1'(side) && hold_mask[side]) begin
          owed_write[side] = 1'b1;
        end else if (publish_mask[side]) begin
          owed_write[side] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
          owed_q[book] <= '0;
        end
      end else if (owed_we) begin
        owed_q[book_s12] <= owed_write;
      end
    end

    // Read at S11, and take the bits that S12 writes in the same cycle for the same book
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_ahead <= 1'b0;
      end else begin
        owed_ahead <= owed_we && book_s12 == slot_book(pipe.s[11]);
      end
    end

    always_ff @(posedge clk) begin
      owed_read <= owed_q[slot_book(pipe.s[11])];
      owed_last <= owed_write;
    end

    assign owed_now = owed_ahead ? owed_last : owed_read;
  end else begin : g_no_owed
    assign owed_now = '0;
  end

  assign owed_s12 = !zero_s12 && owed_now[side_s12];
  assign row_out_s12 = row_filled_s12;

  // Take the changed side from its written row and the other side as it was
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      post_s12[side] = ((op_s12 || merge_s12) && side_s12 == 1'(side)) ?
          shown_of_row(level_filled_s12, USED_W'(TOPN_LEVELS)) : kept_s12[side];
    end
  end

  // Detect a change of the published levels
  assign changed = (op_s12 || merge_s12) && pre_s12 != post_s12[side_s12];
  always_comb begin
    change_mask = '0;
    change_mask[side_s12] = changed;
    if (bookst.state_changed_s12) begin
      change_mask = 2'b11;
    end
  end

  // Carry the first slot of a REPLACE to its second and publish once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replace_mask <= '0;
    end else begin
      replace_mask <= replace_first ? change_mask : 2'b00;
    end
  end

  // Gather the sides to publish before holds
  always_comb begin
    publish_pre = '0;
    if (slot_s12 && !replace_first) begin
      publish_pre = change_mask | (replace_second ? replace_mask : 2'b00);
    end
    if (merge_s12 && (held_s12 || owed_s12)) begin
      publish_pre[side_s12] = 1'b1;
    end
    if (bookst.quiet_s12) begin
      publish_pre = '0;
    end
  end

  // Decide triggers, pulls and holds
  for (genvar side = 0; side < SIDES; side++) begin : g_kept_used
    assign kept_used_s12[side] = kept_s12[side].used;
  end

  gob_topn_far #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) u_far (
      .op              (op_s12),
      .merge           (merge_s12),
      .side            (side_s12),
      .pre_win         (pre_win_s12),
      .pre_far         (pre_far_s12),
      .pre_above       (pre_above_s12),
      .pre_buckets     (pre_buckets),
      .win_bucket      (loop_row.win_bucket),
      .total           (loop_row.total),
      .far_levels      (loop_row.far_levels),
      .far_above       (loop_row.far_above),
      .cached_above    (loop_row.cached_above),
      .owed            (owed_s12),
      .merge_held      (held_s12),
      .cache           (level_filled_s12.cache),
      .post_buckets    (post_buckets),
      .rank_bits       (rank_bits),
      .tail            (level_tail_s12),
      .tail_pos        (level_tail_pos_s12),
      .shown_used      (post_s12[side_s12].used),
      .kept_used       (kept_used_s12),
      .kept_total      (kept_total_s12),
      .kept_tail       (kept_tail_s12),
      .publish         (publish_pre),
      .trig            (level_trig),
      .trig_jump       (level_trig_jump),
      .pull_req        (level_pull),
      .pull_side       (level_pull_side),
      .pull_from       (level_from),
      .pull_wait       (pull_wait),
      .pull_second_req (pull_second_req),
      .pull_second_from(pull_second_from),
      .pull_late       (stat.pull_late),
      .hold            (hold_mask)
  );

  // Take a window write's or zeroing slot's own trigger and pull. Neither publishes, so neither
  // holds a view.
  assign trig           = write_s12 ? write_trig : level_trig;
  assign trig_jump      = write_s12 ? write_need[2] : level_trig_jump;
  assign pull_req       = write_s12 ? write_pull : level_pull;
  assign pull_side      = write_s12 ? side_s12 : level_pull_side;
  assign pull_from      = write_s12 ? write_from : level_from;

  assign publish_mask   = publish_pre & ~hold_mask;
  assign pull_published = publish_mask;

  // Fill both views
  for (genvar side = 0; side < SIDES; side++) begin : g_view
    gob_topn_view u_view (
        .cache(post_s12[side]),
        .side (1'(side)),
        .base (merge_s12 ? loop_row.base : base_s12),
        .view (view.view[side])
    );
  end

  assign view.valid     = publish_mask != '0;
  assign view.side_mask = publish_mask;
  assign view.book      = book_s12;
  assign view.locate    = merge_s12 ? merge_locate_s12 : pipe.s[12].evt.locate;
  assign view.state     = bookst.state_s12;
  assign view.seq       = merge_s12 ? merge_seq_s12 : pipe.s[12].evt.seq;
  assign view.timestamp = merge_s12 ? merge_timestamp_s12 : pipe.s[12].evt.timestamp;


endmodule
