// Order table stash CAM

module gob_ordtab_stash
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S3 lookup
    input  logic           [ORDER_ID_W-1:0] look_id,
    input  logic           [    BOOK_W-1:0] look_book,
    input  logic           [   EPOCH_W-1:0] look_epoch,
    output logic                            look_hit,
    output logic           [   STASH_W-1:0] look_idx,
    output gob_ord_entry_t                  look_entry,

    // Free entry for an ADD
    output logic               free_any,
    output logic [STASH_W-1:0] free_idx,

    // Main pipeline write
    input logic                         main_we,
    input logic           [STASH_W-1:0] main_idx,
    input gob_ord_entry_t               main_entry,

    // Engine write and reservations
    input logic           [ MOTION_SLOTS-1:0] eng_we,
    input logic           [      STASH_W-1:0] eng_idx    [MOTION_SLOTS],
    input gob_ord_entry_t                     eng_entry  [MOTION_SLOTS],
    input logic                               res_set,
    input logic           [      STASH_W-1:0] res_set_idx,
    input logic           [STASH_ENTRIES-1:0] res_clr,

    // Sweeper clear of a stale entry that is not in motion
    input logic               sweep_clr,
    input logic [STASH_W-1:0] sweep_idx,

    // Contents for the engine
    output gob_ord_entry_t                     entries   [STASH_ENTRIES],
    output gob_ord_entry_t                     stored    [STASH_ENTRIES],
    output logic           [STASH_ENTRIES-1:0] pend_sel,
    output gob_ord_entry_t                     pend_entry,
    output logic           [STASH_ENTRIES-1:0] reserved,
    output logic           [        STASH_W:0] used
);

  gob_ord_entry_t                     entry_q      [STASH_ENTRIES];
  logic           [STASH_ENTRIES-1:0] valid_q;
  logic           [STASH_ENTRIES-1:0] reserved_q;
  gob_ord_entry_t                     pend_entry_q;
  gob_ord_entry_t                     view_entry   [STASH_ENTRIES];
  logic           [STASH_ENTRIES-1:0] view_valid;
  logic           [STASH_ENTRIES-1:0] match;
  logic           [STASH_ENTRIES-1:0] free;
  logic           [        STASH_W:0] used_q;
  logic           [STASH_ENTRIES-1:0] eng_sel;
  gob_ord_entry_t                     eng_write    [STASH_ENTRIES];
  logic           [STASH_ENTRIES-1:0] pend_sel_q;
  logic           [STASH_ENTRIES-1:0] sweep_sel;

  // Hold the main write for a cycle
  // The S5 decision arrives late, so the write lands a cycle after it is made. Every reader
  // sees the held write through the view below, which matches the stored state exactly as an
  // immediate write would have left it. The entry select is held decoded, because each of its
  // bits steers a whole entry of the view.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_sel_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
        pend_sel_q[idx] <= main_we && (main_idx == STASH_W'(idx));
      end
    end
  end

  always_ff @(posedge clk) begin
    pend_entry_q <= main_entry;
  end

  // Merge the held write into the view
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      if (pend_sel_q[idx]) begin
        view_entry[idx] = pend_entry_q;
        view_valid[idx] = pend_entry_q.valid;
      end else begin
        view_entry[idx] = entry_q[idx];
        view_valid[idx] = valid_q[idx];
      end
    end
  end

  // Compare every entry
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      match[idx] = view_valid[idx]
                && (view_entry[idx].order_id == look_id)
                && (view_entry[idx].book == book_field(look_book)) &&
          (view_entry[idx].epoch == look_epoch);
      free[idx] = !view_valid[idx] && !reserved_q[idx];
    end
  end

  // Select the matching entry, at most one is live
  always_comb begin
    logic [ORD_ENTRY_W-1:0] look_bits;
    look_hit  = |match;
    look_idx  = '0;
    look_bits = '0;
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      if (match[idx]) begin
        look_idx = STASH_W'(idx);
      end
      look_bits = look_bits | (match[idx] ? ORD_ENTRY_W'(view_entry[idx]) : '0);
    end
    look_entry = look_bits;
  end

  // Pick a free entry
  always_comb begin
    free_any = |free;
    free_idx = '0;
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      if (free[idx]) begin
        free_idx = STASH_W'(idx);
      end
    end
  end

  // Select the engine writer of each entry
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      eng_sel[idx]   = 1'b0;
      eng_write[idx] = eng_entry[0];
      for (int unsigned f = 0; f < MOTION_SLOTS; f++) begin
        if (eng_we[f] && (eng_idx[f] == STASH_W'(idx))) begin
          eng_sel[idx]   = 1'b1;
          eng_write[idx] = eng_entry[f];
        end
      end
      sweep_sel[idx] = sweep_clr && (sweep_idx == STASH_W'(idx));
    end
  end

  // Store entry data, left out of reset because valid guards it
  // The engine and the sweeper decide on the view, so their writes of this cycle are newer than
  // the held main write and win over it.
  always_ff @(posedge clk) begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      if (eng_sel[idx]) begin
        entry_q[idx] <= eng_write[idx];
      end else if (pend_sel_q[idx]) begin
        entry_q[idx] <= pend_entry_q;
      end
    end
  end

  // Update the valid and reserved bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= '0;
      reserved_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
        if (eng_sel[idx]) begin
          valid_q[idx] <= eng_write[idx].valid;
        end else if (sweep_sel[idx]) begin
          valid_q[idx] <= 1'b0;
        end else if (pend_sel_q[idx]) begin
          valid_q[idx] <= pend_entry_q.valid;
        end

        if (res_set && (res_set_idx == STASH_W'(idx))) begin
          reserved_q[idx] <= 1'b1;
        end else if (res_clr[idx]) begin
          reserved_q[idx] <= 1'b0;
        end
      end
    end
  end

  // Count the entries in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= (STASH_W + 1)'(unsigned'($countones(view_valid)));
    end
  end

  // Show the contents to the engine
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      entries[idx]       = view_entry[idx];
      entries[idx].valid = view_valid[idx];
    end
  end

  // Show the stored entries and the held write apart, for readers that select one entry by a
  // registered index and merge the held write after the select
  always_comb begin
    for (int unsigned idx = 0; idx < STASH_ENTRIES; idx++) begin
      stored[idx]       = entry_q[idx];
      stored[idx].valid = valid_q[idx];
    end
  end

  assign pend_sel   = pend_sel_q;
  assign pend_entry = pend_entry_q;
  assign reserved   = reserved_q;
  assign used       = used_q;

endmodule
