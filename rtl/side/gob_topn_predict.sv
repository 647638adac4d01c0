// Refill row prediction at S7

module gob_topn_predict
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                          side,
    input  logic       [       OLDER-1:0] older,
    input  logic       [       OLDER-1:0] removal,
    input  logic       [       OLDER-1:0] adding,
    input  logic       [       OLDER-1:0] open,
    input  logic                          own_open,
    input  logic       [    OFFSET_W-1:0] own_offset  [           OLDER],
    input  logic       [       OLDER-1:0] far_ahead,
    input  logic       [       OLDER-1:0] far_behind,
    input  logic       [       OLDER-1:0] older_refill,
    input  logic       [  LVL_RROW_W-1:0] older_rrow  [           OLDER],
    input  logic       [      USED_W-1:0] used,
    input  logic                          full,
    input  logic       [     ABOVE_W-1:0] far_above,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_cache_t                    cache,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [WIN_BUCKET_W-1:0] rotation,
    input  logic       [      RING_W-1:0] tail_offset,
    input  logic                          tail_above,
    input  logic                          tail_below,
    input  logic       [     S7_NEXT-1:0] found,
    input  logic       [  LVL_RROW_W-1:0] rrow        [         S7_NEXT],
    input  logic       [NEXT_COUNT_W-1:0] running     [LVL_ROWS_PER_WIN],
    output logic                          want,
    output logic       [  LVL_RROW_W-1:0] want_rrow
);

  logic [      RING_W-1:0] own_rank       [OLDER];
  logic [  LVL_RROW_W-1:0] own_rrow       [OLDER];
  logic [  LVL_RROW_W-1:0] own_rank_row   [OLDER];
  logic                    tail_valid;
  logic [      RING_W-1:0] tail_rank;
  logic [  LVL_RROW_W-1:0] tail_rrow;
  logic [     S7_NEXT-1:0] hit_next       [OLDER];
  logic [  LVL_RROW_W-1:0] older_rank_row [OLDER];
  logic [NEXT_COUNT_W-1:0] older_count    [OLDER];
  logic [NEXT_COUNT_W-1:0] older_ahead    [OLDER];
  logic [NEXT_COUNT_W-1:0] own_count      [OLDER];
  logic [NEXT_COUNT_W-1:0] own_ahead      [OLDER];
  logic [     S7_NEXT-1:0] own_next       [OLDER];
  logic [       OLDER-1:0] uncached;
  logic [       OLDER-1:0] before_tail;
  logic [       OLDER-1:0] counted;
  logic [     S7_NEXT-1:0] floor_level;
  logic [     S7_NEXT-1:0] before_next    [OLDER];
  logic [       OLDER-1:0] hit_own        [OLDER];
  logic [       OLDER-1:0] before_own     [OLDER];
  logic [     S7_NEXT-1:0] next_level;
  logic [  LVL_RROW_W-1:0] back_rrow      [OLDER];
  logic [       OLDER-1:0] hit_back       [OLDER];
  logic [         OLDER:0] pushed;
  logic                    ahead;
  logic [       OLDER-1:0] pending;
  logic [       OLDER-1:0] ahead_src;
  logic [       OLDER-1:0] grows_window;
  logic [       OLDER-1:0] shrinks_window;
  logic                    shrinks_own;
  logic [     S7_NEXT-1:0] open_level;
  logic [         OLDER:0] open_pushed;

  // Place the older levels and the tail as last written
  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      own_rank[k]     = rank_of_ring(own_offset[k][RING_W-1:0], rotation, side);
      own_rrow[k]     = own_offset[k][RING_W-1:LVL_SLOT_W];
      own_rank_row[k] = rank_row_of_ring_row(own_rrow[k], rotation, side);
    end
  end

  assign tail_valid = used != '0;
  assign tail_rank  = rank_of_ring(tail_offset, rotation, side);
  assign tail_rrow  = tail_offset[RING_W-1:LVL_SLOT_W];

  // Take the rows of the last four cache entries, tail first, for the levels that pushes out of a
  // full cache bring back. An entry past the window part is a cached far level above the window,
  // whose ring bits name an unrelated row.
  always_comb begin
    for (int unsigned back = 0; back < OLDER; back++) begin
      back_rrow[back] = tail_rrow;
      for (int unsigned k = 0; k < TOPN_CACHE; k++) begin
        if (USED_W'(k + back + 1) == used) begin
          back_rrow[back] = cache.entry[k].offset[RING_W-1:LVL_SLOT_W];
        end
      end
    end
  end

  // Place the older refill rows and the new levels' rows among the next levels up front. A row
  // holds the nth level when the search's running count passes n there and not before.
  always_comb begin
    for (int unsigned k = 0; k < OLDER; k++) begin
      older_rank_row[k] = rank_row_of_ring_row(older_rrow[k], rotation, side);
      older_count[k] = running[older_rank_row[k]];
      older_ahead[k] = (older_rank_row[k] == '0) ? '0 : running[older_rank_row[k]-1'b1];
      own_count[k] = running[own_rank_row[k]];
      own_ahead[k] = (own_rank_row[k] == '0) ? '0 : running[own_rank_row[k]-1'b1];
      uncached[k] = !far_ahead[k]
                 && (!tail_valid || tail_above || (!tail_below && own_rank[k] > tail_rank));
      before_tail[k] = far_ahead[k]
                    || (tail_valid && !tail_above && (tail_below || own_rank[k] < tail_rank));
      for (int unsigned back = 0; back < OLDER; back++) begin
        hit_back[k][back] = older_rrow[k] == back_rrow[back];
      end
      for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
        hit_next[k][nth] = older_count[k] > NEXT_COUNT_W'(nth)
                        && older_ahead[k] <= NEXT_COUNT_W'(nth);
        before_next[k][nth] = found[nth] && own_count[k] <= NEXT_COUNT_W'(nth);
        own_next[k][nth] = own_count[k] > NEXT_COUNT_W'(nth) && own_ahead[k] <= NEXT_COUNT_W'(nth);
      end
      for (int unsigned other = 0; other < OLDER; other++) begin
        hit_own[k][other]    = older_rrow[k] == own_rrow[other];
        before_own[k][other] = own_rank_row[k] < own_rank_row[other];
      end
    end
  end

  // Leave out older levels below the window, which no window level follows
  assign counted = older & ~far_behind;

  // Track the far levels above the window. A removal there opens a place in the cache's window
  // part (grows_window) while the count is at most eight, and a new one takes a place
  // (shrinks_window) while it is below eight. An ADD to an existing far level is counted as new,
  // so the count can run high.
  always_comb begin
    logic [ABOVE_W-1:0] above_count;
    above_count = far_above;
    for (int unsigned k = 0; k < OLDER; k++) begin
      grows_window[k]   = !far_ahead[k] || above_count <= ABOVE_W'(TOPN_CACHE);
      shrinks_window[k] = !far_ahead[k] || above_count < ABOVE_W'(TOPN_CACHE);
      if (counted[k] && far_ahead[k] && adding[k]) begin
        above_count = above_count + 1'b1;
      end else if (counted[k] && far_ahead[k] && removal[k] && above_count != '0) begin
        above_count = above_count - 1'b1;
      end
    end
    shrinks_own = above_count < ABOVE_W'(TOPN_CACHE);
  end

  // Follow the older slots along the levels past the tail. Pushed-out levels come back first,
  // last one out leading. A removal appends the next level only when it read that level's row,
  // and an uncached level once removed is not taken back.
  always_comb begin
    logic             next_found;
    logic             next_hit;
    logic             next_after;
    logic             back_hit;
    logic             advanced;
    logic [OLDER-1:0] caught;
    next_level  = S7_NEXT'(1'b1);
    floor_level = S7_NEXT'(1'b1);
    pushed      = (OLDER + 1)'(1'b1);
    ahead       = 1'b0;
    ahead_src   = '0;
    pending     = '0;
    for (int unsigned k = 0; k < OLDER; k++) begin
      next_found = |(found & next_level);
      back_hit = |(hit_back[k] & pushed[OLDER:1]);
      next_hit = !pushed[0] ? back_hit : ahead ? |(hit_own[k] & ahead_src)
                                                 : |(hit_next[k] & next_level);
      next_after = ahead ? |(before_own[k] & ahead_src) : |(before_next[k] & next_level);
      advanced = 1'b0;
      if (counted[k] && removal[k] && uncached[k]) begin
        if (pushed[0] && !ahead && next_found && |(own_next[k] & next_level)
            && !next_level[S7_NEXT-1]) begin
          if (next_level == floor_level) begin
            floor_level = floor_level << 1;
          end
          next_level = next_level << 1;
          advanced   = 1'b1;
        end
      end else if (counted[k] && removal[k] && older_refill[k] && grows_window[k]) begin
        if (next_hit) begin
          if (!pushed[0]) begin
            pushed = pushed >> 1;
          end else if (ahead) begin
            ahead = 1'b0;
          end else if (next_found && !next_level[S7_NEXT-1]) begin
            next_level = next_level << 1;
            advanced   = 1'b1;
          end
        end
      end else if (counted[k] && adding[k] && before_tail[k]) begin
        if (full && shrinks_window[k]) begin
          if (next_level != floor_level) begin
            next_level = next_level >> 1;
          end else if (!pushed[OLDER]) begin
            pushed = pushed << 1;
          end
        end
      end else if (counted[k] && adding[k] && (!next_found || next_after)) begin
        ahead     = 1'b1;
        ahead_src = OLDER'(1'b1) << k;
      end else if (counted[k] && adding[k]) begin
        pending[k] = 1'b1;
      end

      // Let a new level that lies before the level just reached become the next one
      for (int unsigned other = 0; other < OLDER; other++) begin
        caught[other] = pending[other]
                     && (!(|(found & next_level)) || |(before_next[other] & next_level));
      end
      if (advanced && !ahead && caught != '0) begin
        ahead     = 1'b1;
        ahead_src = caught & (~caught + 1'b1);
        pending   = pending & ~ahead_src;
      end
    end
  end

  // Step back once more for an ADD whose level may or may not exist, and once for each such ADD
  // ahead of it. The younger slots take it for an order added to an existing level, so it reads
  // the row of the level that it pushes out if it makes a new one.
  always_comb begin
    int unsigned steps;
    steps = 1;
    for (int unsigned k = 0; k < OLDER; k++) begin
      if (counted[k] && open[k]) begin
        steps = steps + 1;
      end
    end
    open_level  = next_level;
    open_pushed = pushed;
    for (int unsigned step = 0; step < OLDER; step++) begin
      if (step < steps) begin
        if (open_level != floor_level) begin
          open_level = open_level >> 1;
        end else if (!open_pushed[OLDER]) begin
          open_pushed = open_pushed << 1;
        end
      end
    end
  end

  // Pick the row to read
  always_comb begin
    want      = |(found & next_level);
    want_rrow = '0;
    for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
      if (next_level[nth]) begin
        want_rrow = rrow[nth];
      end
    end
    for (int unsigned k = 0; k < OLDER; k++) begin
      if (ahead && ahead_src[k]) begin
        want      = 1'b1;
        want_rrow = own_rrow[k];
      end
    end
    for (int unsigned back = 0; back < OLDER; back++) begin
      if (pushed[back+1]) begin
        want      = 1'b1;
        want_rrow = back_rrow[back];
      end
    end
    if (own_open && full && shrinks_own) begin
      want = |(found & open_level) || !open_pushed[0];
      for (int unsigned nth = 0; nth < S7_NEXT; nth++) begin
        if (open_level[nth]) begin
          want_rrow = rrow[nth];
        end
      end
      for (int unsigned back = 0; back < OLDER; back++) begin
        if (open_pushed[back+1]) begin
          want_rrow = back_rrow[back];
        end
      end
    end
  end

endmodule
