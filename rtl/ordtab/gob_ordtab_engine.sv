// Order table displacement engine

module gob_ordtab_engine
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
#(
    parameter int unsigned FLIGHT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Stash contents and control
    input  gob_ord_entry_t                     stash_entry     [STASH_ENTRIES],
    input  gob_ord_entry_t                     stash_stored    [STASH_ENTRIES],
    input  logic           [STASH_ENTRIES-1:0] stash_pend_sel,
    input  gob_ord_entry_t                     stash_pend_entry,
    input  logic           [STASH_ENTRIES-1:0] stash_reserved,
    output logic           [ MOTION_SLOTS-1:0] stash_we,
    output logic           [      STASH_W-1:0] stash_idx       [ MOTION_SLOTS],
    output gob_ord_entry_t                     stash_wentry    [ MOTION_SLOTS],
    output logic                               res_set,
    output logic           [      STASH_W-1:0] res_set_idx,
    output logic           [STASH_ENTRIES-1:0] res_clr,

    // Second read ports
    output logic [ ORD_BANKS-1:0] re2,
    output logic [ORD_ROW_AW-1:0] raddr2[ORD_BANKS],
    input  logic [ ORD_BANKS-1:0] gnt2,
    input  logic [     ROW_W-1:0] rdata2[ORD_BANKS],

    // Locate and epoch of every book, for the rehash and the stale check
    input gob_book_key_t book_key[NUM_BOOKS],

    // Main pipeline write in this cycle, before its accept is known
    input logic                  main_valid,
    input logic [ORD_BANK_W-1:0] main_bank,
    input logic [ORD_ROW_AW-1:0] main_row,
    input logic                  main_kick,

    // Sweeper clear in this cycle
    input logic [ ORD_BANKS-1:0] sweep_valid,
    input logic [ORD_ROW_AW-1:0] sweep_row  [ORD_BANKS],

    // Order IDs of the slots in S2 to S5, and in S1 to S4 for the next cycle
    input logic [    FLIGHT-1:0] flight_valid,
    input logic [ORDER_ID_W-1:0] flight_id        [FLIGHT],
    input logic [    FLIGHT-1:0] next_flight_valid,
    input logic [ORDER_ID_W-1:0] next_flight_id   [FLIGHT],

    // Table writes of moves and kicks, one per bank
    output logic           [   ORD_BANKS-1:0] eng_we,
    output logic           [  ORD_ROW_AW-1:0] eng_row  [ORD_BANKS],
    output logic           [   ORD_BANKS-1:0] eng_way,
    output gob_ord_entry_t                    eng_entry[ORD_BANKS],
    output logic           [MOTION_SLOTS-1:0] kick
);

  // Motion slot state
  logic           [ MOTION_SLOTS-1:0] busy_q;
  logic           [      STASH_W-1:0] sidx_q            [MOTION_SLOTS];
  logic           [       KICK_W-1:0] kicks_q           [MOTION_SLOTS];
  logic           [ MOTION_SLOTS-1:0] prev_valid_q;
  logic           [   ORD_SLOT_W-1:0] prev_slot_q       [MOTION_SLOTS];
  logic           [   ORD_ROW_AW-1:0] rows_q            [MOTION_SLOTS] [ORD_BANKS];
  logic           [    ORD_BANKS-1:0] have_q            [MOTION_SLOTS];
  logic           [    ORD_BANKS-1:0] pend_q            [MOTION_SLOTS];
  logic           [    ORD_BANKS-1:0] pend_dirty_q      [MOTION_SLOTS];
  logic           [        ROW_W-1:0] copy_q            [MOTION_SLOTS] [ORD_BANKS];
  logic           [ MOTION_SLOTS-1:0] stale_q;

  // Read return tags, two stages per bank
  logic           [ MOTION_SLOTS-1:0] tag1_q            [   ORD_BANKS];
  logic           [ MOTION_SLOTS-1:0] tag2_q            [   ORD_BANKS];

  // Arbitration state
  logic           [             15:0] lfsr_q;
  logic           [     MOTION_W-1:0] rr_q;
  logic           [      STASH_W-1:0] start_ptr_q;

  // Bucket data as seen this cycle, returning reads included
  logic           [    ORD_BANKS-1:0] arrive            [MOTION_SLOTS];
  logic           [    ORD_BANKS-1:0] have_now          [MOTION_SLOTS];
  logic           [        ROW_W-1:0] row_now           [MOTION_SLOTS] [ORD_BANKS];

  // Per-slot decision
  gob_ord_entry_t                     cur_entry         [MOTION_SLOTS];
  gob_ord_entry_t                     slot_entry        [MOTION_SLOTS] [ORD_SLOTS];
  logic           [    ORD_SLOTS-1:0] free_mask         [MOTION_SLOTS];
  logic           [ MOTION_SLOTS-1:0] any_free;
  logic           [   ORD_SLOT_W-1:0] target            [MOTION_SLOTS];
  logic           [   ORD_BANK_W-1:0] target_bank       [MOTION_SLOTS];
  gob_ord_entry_t                     victim            [MOTION_SLOTS];
  logic           [ MOTION_SLOTS-1:0] ready;
  logic           [ MOTION_SLOTS-1:0] abort;
  logic           [ MOTION_SLOTS-1:0] give_up;
  logic           [ MOTION_SLOTS-1:0] blocked;
  logic           [ MOTION_SLOTS-1:0] drop;
  logic           [STASH_ENTRIES-1:0] stash_in_flight;
  logic           [STASH_ENTRIES-1:0] stash_in_flight_q;
  logic           [    ORD_SLOTS-1:0] slot_in_flight    [MOTION_SLOTS];
  logic           [ MOTION_SLOTS-1:0] request;

  // Granted writes
  logic           [    ORD_BANKS-1:0] grant_any;
  logic           [    ORD_BANKS-1:0] grant_ok;
  logic           [     MOTION_W-1:0] grant_slot        [   ORD_BANKS];
  logic           [ MOTION_SLOTS-1:0] fire;
  logic           [ MOTION_SLOTS-1:0] fire_kick;
  logic           [ MOTION_SLOTS-1:0] moved;

  // Start of a new motion
  logic           [STASH_ENTRIES-1:0] start_cand;
  logic                               start;
  logic           [      STASH_W-1:0] start_idx;
  logic           [     MOTION_W-1:0] start_slot;
  logic           [   ORD_ROW_AW-1:0] start_rows        [   ORD_BANKS];
  logic                               cand_valid;
  logic           [      STASH_W-1:0] cand_idx;
  logic                               pick_valid_q;
  logic           [      STASH_W-1:0] pick_idx_q;
  logic           [   ORD_ROW_AW-1:0] cand_rows         [   ORD_BANKS];
  logic                               cand_valid_q;
  logic           [      STASH_W-1:0] cand_idx_q;
  logic           [   ORD_ROW_AW-1:0] cand_rows_q       [   ORD_BANKS];
  logic           [   ORD_ROW_AW-1:0] kick_rows         [MOTION_SLOTS] [ORD_BANKS];
  gob_book_key_t                      cand_key;
  gob_book_key_t                      victim_key        [MOTION_SLOTS];
  logic                               cand_stale;
  logic                               cand_stale_q;
  logic           [ MOTION_SLOTS-1:0] victim_stale;

  // Read issue
  logic           [    ORD_BANKS-1:0] read_any;
  logic           [    ORD_BANKS-1:0] read_start;
  logic           [     MOTION_W-1:0] read_slot         [   ORD_BANKS];
  logic           [    ORD_BANKS-1:0] start_hit;
  logic           [    ORD_BANKS-1:0] held_hit          [MOTION_SLOTS];

  // Writes in this cycle that make a held bucket copy stale
  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      logic main_here;
      main_here = main_valid && (main_bank == ORD_BANK_W'(b));
      start_hit[b] = (main_here && (main_row == start_rows[b]))
                  || (eng_we[b] && (eng_row[b] == start_rows[b]))
                  || (sweep_valid[b] && (sweep_row[b] == start_rows[b]));
      for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
        held_hit[m][b] = (main_here && (main_row == rows_q[m][b]))
                      || (eng_we[b] && (eng_row[b] == rows_q[m][b]))
                      || (sweep_valid[b] && (sweep_row[b] == rows_q[m][b]));
      end
    end
  end

  // Decide on read data in the cycle it returns, to save a cycle per hop
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        arrive[m][b]   = tag2_q[b][m];
        have_now[m][b] = have_q[m][b] || (arrive[m][b] && !pend_dirty_q[m][b]);
        row_now[m][b]  = arrive[m][b] ? rdata2[b] : copy_q[m][b];
      end
    end
  end

  // Unpack the bucket copies, and read each entry in motion with the held stash write merged in
  // after the select
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      cur_entry[m] = stash_pend_sel[sidx_q[m]] ? stash_pend_entry : stash_stored[sidx_q[m]];
      for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
        slot_entry[m][s] = row_now[m][s/ORD_WAYS][(s%ORD_WAYS)*ORD_ENTRY_W+:ORD_ENTRY_W];
        free_mask[m][s]  = !slot_entry[m][s].valid;
      end
    end
  end

  // Choose a free slot or a victim
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      logic [ORD_SLOT_W-1:0] pick;
      any_free[m] = |free_mask[m];

      // Never kick back into the bucket the entry just left, it is full
      pick = lfsr_q[ORD_SLOT_W-1:0];
      if (prev_valid_q[m] && (pick[ORD_SLOT_W-1:1] == prev_slot_q[m][ORD_SLOT_W-1:1])) begin
        pick = pick + ORD_SLOT_W'(ORD_WAYS);
      end
      for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
        if (free_mask[m][s]) begin
          pick = ORD_SLOT_W'(s);
        end
      end
      target[m]      = pick;
      target_bank[m] = ORD_BANK_W'(pick / ORD_WAYS);
      victim[m]      = slot_entry[m][pick];
    end
  end

  // Compare every stash entry with the keys that will be in S2 to S5 next cycle. An entry in
  // motion keeps its key until its next decision, which comes two cycles after a kick or a
  // start at the earliest, so the registered result is never older than its key.
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      stash_in_flight[idx] = 1'b0;
      for (int unsigned k = 0; k < FLIGHT; k++) begin
        if (next_flight_valid[k] && (next_flight_id[k][FLIGHT_KEY_W-1:0]
                                     == stash_entry[idx].order_id[FLIGHT_KEY_W-1:0])) begin
          stash_in_flight[idx] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_in_flight_q <= '0;
    end else begin
      stash_in_flight_q <= stash_in_flight;
    end
  end

  // Compare every held slot with the keys in flight, beside the victim mux
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
        slot_in_flight[m][s] = 1'b0;
        for (int unsigned k = 0; k < FLIGHT; k++) begin
          if (flight_valid[k] && (flight_id[k][FLIGHT_KEY_W-1:0]
                                  == slot_entry[m][s].order_id[FLIGHT_KEY_W-1:0])) begin
            slot_in_flight[m][s] = 1'b1;
          end
        end
      end
    end
  end

  // Decide each motion slot
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      logic key_hit;
      logic busy_bank;
      ready[m] = busy_q[m] && (&have_now[m]);
      abort[m] = ready[m] && !cur_entry[m].valid;

      // Drop an entry whose book has moved to a new epoch instead of placing it. It waits for
      // its reads like any decision, so no read returns to a slot that has started again.
      drop[m] = ready[m] && cur_entry[m].valid && stale_q[m];
      give_up[m] = ready[m] && cur_entry[m].valid && !stale_q[m] && !any_free[m]
                && (kicks_q[m] == KICK_W'(MAX_KICKS));

      key_hit = stash_in_flight_q[sidx_q[m]] || (!any_free[m] && slot_in_flight[m][target[m]]);
      blocked[m] = key_hit;

      busy_bank = main_valid && (main_bank == target_bank[m]);
      request[m] = ready[m] && cur_entry[m].valid && !stale_q[m] && !give_up[m] && !blocked[m]
                && !busy_bank;
    end
  end

  // Grant one move or kick per bank, rotating priority
  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      grant_any[b]  = 1'b0;
      grant_slot[b] = '0;
      for (int unsigned offset = 0; offset < MOTION_SLOTS; offset++) begin
        logic [MOTION_W-1:0] m;
        m = rr_q + MOTION_W'(offset);
        if (request[m] && (target_bank[m] == ORD_BANK_W'(b))) begin
          grant_any[b]  = 1'b1;
          grant_slot[b] = m;
        end
      end
    end

    // Hold back kicks past the cycle's limit, the main slot's kick counted first
    begin
      int unsigned kicks_granted;
      kicks_granted = main_kick ? 1 : 0;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        grant_ok[b] = grant_any[b];
        if (grant_any[b] && !any_free[grant_slot[b]]) begin
          if (kicks_granted < CYCLE_KICKS) begin
            kicks_granted++;
          end else begin
            grant_ok[b] = 1'b0;
          end
        end
      end
    end

    fire = '0;
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      if (grant_ok[b]) begin
        fire[grant_slot[b]] = 1'b1;
      end
    end
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      fire_kick[m] = fire[m] && !any_free[m];
      moved[m]     = fire[m] && any_free[m];
    end
  end

  // Drive the table writes of the granted slots
  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      eng_we[b]    = grant_ok[b];
      eng_row[b]   = rows_q[grant_slot[b]][b];
      eng_way[b]   = target[grant_slot[b]][0];
      eng_entry[b] = cur_entry[grant_slot[b]];
    end
  end

  // Drive the stash write of each granted or dropping slot, the victim of a kick or an empty entry
  always_comb begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      stash_we[m]     = fire[m] || drop[m];
      stash_idx[m]    = sidx_q[m];
      stash_wentry[m] = fire_kick[m] ? victim[m] : '0;
    end
  end

  assign kick = fire_kick;

  // Release reservations
  always_comb begin
    res_clr = '0;
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      if (abort[m] || give_up[m] || moved[m] || drop[m]) begin
        res_clr[sidx_q[m]] = 1'b1;
      end
    end
  end

  // Find the lowest set entry with a tree rather than a chain over the entries
  function automatic logic [STASH_W-1:0] first_entry(input logic [STASH_ENTRIES-1:0] flags);
    logic [STASH_W-1:0] index;
    index = '0;
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      logic [STASH_ENTRIES-1:0] below;
      below = ~({STASH_ENTRIES{1'b1}} << idx);
      index = index | ((flags[idx] && ((flags & below) == '0)) ? STASH_W'(idx) : '0);
    end
    return index;
  endfunction

  // Pick the next stash entry to put in motion two cycles ahead, then look up its book and hash
  // it, so a start reads its buckets at once from registered rows. A valid entry that is not
  // reserved keeps its key, so rows hashed from an entry that is valid and unreserved both then
  // and at the start still fit. The two entries on their way to a start are left out of the pick.
  always_comb begin
    logic [STASH_ENTRIES-1:0] upper;
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      start_cand[idx] = stash_entry[idx].valid && !stash_reserved[idx]
                     && !(pick_valid_q && (pick_idx_q == STASH_W'(idx)))
                     && !(cand_valid_q && (cand_idx_q == STASH_W'(idx)));
      upper[idx] = start_cand[idx] && (STASH_W'(idx) >= start_ptr_q);
    end

    // First candidate at or after the pointer, else the first of all
    cand_idx   = (upper != '0) ? first_entry(upper) : first_entry(start_cand);
    cand_valid = |start_cand;
  end

  // Start the registered candidate in an idle motion slot
  always_comb begin
    logic idle_any;
    idle_any   = 1'b0;
    start_slot = '0;
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      if (!busy_q[m]) begin
        idle_any   = 1'b1;
        start_slot = MOTION_W'(m);
      end
    end
    start = enable && idle_any && cand_valid_q && stash_entry[cand_idx_q].valid
         && !stash_reserved[cand_idx_q];
    start_idx = cand_idx_q;
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      start_rows[b] = cand_rows_q[b];
    end
  end

  assign res_set     = start;
  assign res_set_idx = start_idx;

  // Look up the book of the candidate and of each victim
  always_comb begin
    cand_key   = book_key[stash_entry[pick_idx_q].book[BOOK_W-1:0]];
    cand_stale = cand_key.epoch != stash_entry[pick_idx_q].epoch;
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      victim_key[m]   = book_key[victim[m].book[BOOK_W-1:0]];
      victim_stale[m] = victim_key[m].epoch != victim[m].epoch;
    end
  end

  // Register the pick, then the candidate and its rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
      cand_valid_q <= 1'b0;
      cand_idx_q   <= '0;
      cand_stale_q <= 1'b0;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        cand_rows_q[b] <= '0;
      end
    end else begin
      pick_valid_q <= cand_valid;
      pick_idx_q   <= cand_idx;
      cand_valid_q <= pick_valid_q && stash_entry[pick_idx_q].valid && !stash_reserved[pick_idx_q];
      cand_idx_q   <= pick_idx_q;
      cand_stale_q <= cand_stale;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        cand_rows_q[b] <= cand_rows[b];
      end
    end
  end

  // Hash the key of the next start and of each kick
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_hash
    gob_ordtab_hash #(
        .BANK(b)
    ) u_start_hash (
        .locate  (cand_key.locate),
        .order_id(stash_entry[pick_idx_q].order_id),
        .row     (cand_rows[b])
    );

    for (genvar m = 0; m < MOTION_SLOTS; m++) begin : g_kick
      gob_ordtab_hash #(
          .BANK(b)
      ) u_kick_hash (
          .locate  (victim_key[m].locate),
          .order_id(victim[m].order_id),
          .row     (kick_rows[m][b])
      );
    end
  end

  // Issue second-port reads, one motion slot per bank, a starting slot at once
  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      read_any[b]   = 1'b0;
      read_start[b] = 1'b0;
      read_slot[b]  = '0;
      for (int unsigned offset = 0; offset < MOTION_SLOTS; offset++) begin
        logic [MOTION_W-1:0] m;
        m = rr_q + MOTION_W'(offset);
        if (busy_q[m] && !have_q[m][b] && !pend_q[m][b]) begin
          read_any[b]  = 1'b1;
          read_slot[b] = m;
        end
      end
      raddr2[b] = rows_q[read_slot[b]][b];
      if (!read_any[b] && start) begin
        read_any[b]   = 1'b1;
        read_start[b] = 1'b1;
        read_slot[b]  = start_slot;
        raddr2[b]     = start_rows[b];
      end
      re2[b] = read_any[b];
    end
  end

  // Track the read return tags, one-hot by motion slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        tag1_q[b] <= '0;
        tag2_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        tag1_q[b] <= gnt2[b] ? (MOTION_SLOTS'(1'b1) << read_slot[b]) : '0;
        tag2_q[b] <= tag1_q[b];
      end
    end
  end

  // Capture the bucket copies
  always_ff @(posedge clk) begin
    for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        if (tag2_q[b][m]) begin
          copy_q[m][b] <= rdata2[b];
        end
      end
    end
  end

  // Advance each motion slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= '0;
      prev_valid_q <= '0;
      stale_q      <= '0;
      for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
        sidx_q[m]       <= '0;
        kicks_q[m]      <= '0;
        prev_slot_q[m]  <= '0;
        have_q[m]       <= '0;
        pend_q[m]       <= '0;
        pend_dirty_q[m] <= '0;
        for (int unsigned b = 0; b < ORD_BANKS; b++) begin
          rows_q[m][b] <= '0;
        end
      end
    end else begin
      for (int unsigned m = 0; m < MOTION_SLOTS; m++) begin
        // Track reads and writes on the held buckets
        for (int unsigned b = 0; b < ORD_BANKS; b++) begin
          if (arrive[m][b]) begin
            pend_q[m][b] <= 1'b0;
            have_q[m][b] <= !(pend_dirty_q[m][b] || held_hit[m][b]);
          end else if (pend_q[m][b]) begin
            pend_dirty_q[m][b] <= pend_dirty_q[m][b] || held_hit[m][b];
          end else if (have_q[m][b] && held_hit[m][b]) begin
            have_q[m][b] <= 1'b0;
          end

          // A write in the cycle of the read is not seen by it
          if (read_any[b] && !read_start[b] && gnt2[b] && (read_slot[b] == MOTION_W'(m))) begin
            pend_q[m][b]       <= 1'b1;
            pend_dirty_q[m][b] <= held_hit[m][b];
          end
        end

        // Finish, stop or carry on with the victim
        if (fire_kick[m]) begin
          kicks_q[m]      <= kicks_q[m] + 1'b1;
          prev_valid_q[m] <= 1'b1;
          prev_slot_q[m]  <= target[m];
          stale_q[m]      <= victim_stale[m];

          // The victim's bucket in the kicked bank is the one just read, and it is full
          have_q[m]       <= ORD_BANKS'(1'b1) << target_bank[m];
          for (int unsigned b = 0; b < ORD_BANKS; b++) begin
            rows_q[m][b] <= kick_rows[m][b];
          end
        end
        if (moved[m] || abort[m] || give_up[m] || drop[m]) begin
          busy_q[m] <= 1'b0;
        end

        // Take a new stash entry
        if (start && (start_slot == MOTION_W'(m))) begin
          busy_q[m]       <= 1'b1;
          sidx_q[m]       <= start_idx;
          kicks_q[m]      <= '0;
          prev_valid_q[m] <= 1'b0;
          stale_q[m]      <= cand_stale_q;
          have_q[m]       <= '0;
          pend_q[m]       <= read_start & gnt2;
          pend_dirty_q[m] <= start_hit;
          for (int unsigned b = 0; b < ORD_BANKS; b++) begin
            rows_q[m][b] <= start_rows[b];
          end
        end
      end
    end
  end

  // Step the arbitration state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q      <= 16'hACE1;
      rr_q        <= '0;
      start_ptr_q <= '0;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      rr_q   <= rr_q + 1'b1;
      if (start) begin
        start_ptr_q <= start_idx + 1'b1;
      end
    end
  end

endmodule
