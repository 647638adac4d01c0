// Filled cache of the slot ahead with the slot's own operation

module gob_topn_carry
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  logic                              operate,
    input  gob_cache_t                        ahead,
    input  logic             [   TOTAL_W-1:0] ahead_total,
    input  logic             [    USED_W-1:0] cached_above,
    input  logic             [    USED_W-1:0] reserved,
    input  logic             [    USED_W-1:0] reserved_next,
    input  logic             [  BUCKET_W-1:0] win_bucket,
    input  logic                              side,
    input  logic             [  OFFSET_W-1:0] offset,
    input  logic             [     CNT_W-1:0] old_count,
    input  gob_level_t                        new_level,
    input  logic                              refused,
    input  logic                              merge,
    input  gob_cache_entry_t [TOPN_CACHE-1:0] merged,
    input  logic             [    USED_W-1:0] merged_above,
    output gob_cache_t                        cache,
    output logic             [  OFFSET_W-1:0] tail
);

  localparam int unsigned CACHE = TOPN_CACHE;

  logic             [   CACHE-1:0] live;
  logic             [   CACHE-1:0] hit;
  logic             [   CACHE-1:0] leading;
  logic             [   CACHE-1:0] from_hit;
  logic                            found;
  logic                            remove;
  logic                            insert;
  logic                            above;
  logic                            head_insert;
  logic             [OFFSET_W-1:0] head_offset;
  logic             [    USED_W:0] conceptual;
  logic             [    USED_W:0] capacity;
  gob_cache_entry_t                own;
  /* verilator lint_off UNUSEDSIGNAL */
  gob_cache_t                      opened;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare the slot's level with every cached level. The cache is in price order, so the
  // levels ahead of the slot's level form a prefix.
  assign live = live_of(ahead.used);

  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      hit[k]    = live[k] && ahead.entry[k].offset == offset;
      leading[k] = live[k] && key_of(ahead.entry[k].offset, side) < key_of(offset, side);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CACHE; k++) begin
      from_hit[k] = 1'b0;
      for (int unsigned m = 0; m <= k; m++) begin
        from_hit[k] = from_hit[k] || hit[m];
      end
    end
  end

  // Find the last cached far level above the window, which a new one must lead to be cached
  assign head_offset = offset_at(ahead, cached_above, '0);

  assign above = !in_window(offset, win_bucket) && better_than_window(offset, win_bucket, side);
  assign head_insert = (cached_above != '0 && key_of(
      offset, side
  ) < key_of(
      head_offset, side
  )) || (reserved == '0 && cached_above < USED_W'(CACHE));
  assign conceptual = (USED_W + 1)'(ahead.used) + (USED_W + 1)'(reserved);
  assign capacity = (USED_W + 1)'(CACHE) - (USED_W + 1)'(reserved_next);

  // Open the places that a pull merge fills behind the cached far levels above the window
  assign opened = opened_at(ahead, cached_above, merged_above - cached_above);

  // Remove an emptied level, and put a new one in ahead of the tail, or behind it when the cache
  // held every level of the side. A far level above the window goes in as the loop decides.
  assign found = operate && hit != '0;
  assign remove = found && new_level.count == '0;
  assign insert = operate && !found && !refused && old_count == '0 && new_level.count != '0
               && (above ? head_insert
                         : (leading != live || (conceptual < (USED_W + 1)'(CACHE)
                                                && TOTAL_W'(conceptual) == ahead_total)));
  assign own = '{offset: offset, qty: new_level.qty, count: new_level.count};

  always_comb begin
    cache = ahead;
    if (remove) begin
      cache.used = ahead.used - 1'b1;
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (from_hit[k]) begin
          cache.entry[k] = (k + 1 < CACHE) ? ahead.entry[k+1] : '0;
        end
      end
    end else if (insert) begin
      cache.used = (ahead.used < USED_W'(CACHE)) ? ahead.used + 1'b1 : ahead.used;
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (!leading[k]) begin
          cache.entry[k] = (k == 0 || leading[k-1]) ? own : ahead.entry[k-1];
        end
      end
    end else if (operate) begin
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (hit[k]) begin
          cache.entry[k].qty   = new_level.qty;
          cache.entry[k].count = new_level.count;
        end
      end
    end

    // Put the far levels that a pull merge took into reserved places into the filled cache too,
    // since the loop merged them into the row before that fill
    if (merge && merged_above > cached_above) begin
      cache.used = ahead.used + (merged_above - cached_above);
      for (int unsigned k = 0; k < CACHE; k++) begin
        if (USED_W'(k) >= cached_above && USED_W'(k) < merged_above) begin
          cache.entry[k] = merged[k];
        end else if (USED_W'(k) >= merged_above) begin
          cache.entry[k] = opened.entry[k];
        end
      end
    end

    // Leave the places that stay reserved after the operation
    if ((USED_W + 1)'(cache.used) > capacity) begin
      cache.used = USED_W'(capacity);
    end
  end

  // Keep the tail beside the cache
  assign tail = tail_of(cache, '0);

endmodule
