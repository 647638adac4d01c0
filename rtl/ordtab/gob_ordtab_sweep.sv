// Order table stale-epoch sweeper

module gob_ordtab_sweep
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Second read port of every bank, taken when the engine leaves it free
    input  logic [ ORD_BANKS-1:0] eng_re2,
    output logic [ ORD_BANKS-1:0] re2,
    output logic [ORD_ROW_AW-1:0] raddr2 [ORD_BANKS],
    input  logic [ ORD_BANKS-1:0] gnt2,
    input  logic [     ROW_W-1:0] rdata2 [ORD_BANKS],

    // Other writes in this cycle, the main slot before its accept is known
    input logic                  main_valid,
    input logic [ORD_BANK_W-1:0] main_bank,
    input logic [ORD_ROW_AW-1:0] main_row,
    input logic [ ORD_BANKS-1:0] eng_we,
    input logic [ORD_ROW_AW-1:0] eng_row   [ORD_BANKS],

    // Clears of stale entries, one row per bank, asked for and done
    output logic [ ORD_BANKS-1:0] wreq,
    output logic [ ORD_BANKS-1:0] we,
    output logic [ORD_ROW_AW-1:0] waddr[ORD_BANKS],
    output logic [  ORD_WAYS-1:0] wmask[ORD_BANKS],

    // Stash entries
    input  gob_ord_entry_t                     stash_stored    [STASH_ENTRIES],
    input  logic           [STASH_ENTRIES-1:0] stash_pend_sel,
    // Only the valid, epoch and book fields of the held write are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gob_ord_entry_t                     stash_pend_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [STASH_ENTRIES-1:0] stash_reserved,
    output logic                               stash_clr,
    output logic           [      STASH_W-1:0] stash_idx,

    // Epochs of the books under check, and the end of each pass over every row and the stash
    output logic [ORD_SWEEP_LOOKUPS-1:0][ BOOK_W-1:0] sweep_book,
    input  logic [ORD_SWEEP_LOOKUPS-1:0][EPOCH_W-1:0] sweep_epoch,
    output logic                                      pass_done
);

  localparam int unsigned STASH_LOOKUP = ORD_BANKS * ORD_WAYS;
  localparam logic [ORD_ROW_AW-1:0] LAST_ROW = ORD_ROW_AW'(ORD_ROWS - 1);

  // Fields of an entry that decide whether it is stale
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [BOOK_W-1:0]  book;
  } sweep_tag_t;

  logic       [ ORD_BANKS-1:0] lane_done;

  // Rows checked, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ ORD_BANKS-1:0] row_done;
  logic       [ORD_ROW_AW-1:0] row_checked  [ORD_BANKS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        pass_now;
  logic       [   STASH_W-1:0] stash_idx_q;
  logic       [   STASH_W-1:0] stash_seen_q;
  logic                        pass_done_q;
  sweep_tag_t                  stored_tag;
  sweep_tag_t                  pend_tag;
  sweep_tag_t                  stash_tag;

  // One pipelined lane per bank: read, data, epoch check, clear
  // A lane that cannot finish its oldest row drops the younger reads and reads them again
  // later, so rows are checked in order and no row data has to wait for a busy write port.
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_lane
    logic       [ORD_ROW_AW-1:0] next_q;
    logic                        issued_q;
    logic                        done_q;
    logic       [           3:1] valid_q;
    logic       [ORD_ROW_AW-1:0] row_q     [     1:4];
    logic       [           4:1] dirty_q;
    logic                        valid4_q;
    sweep_tag_t                  tag_q     [ORD_WAYS];
    logic       [  ORD_WAYS-1:0] stale_q;
    logic       [  ORD_WAYS-1:0] stale_d;
    logic                        bank_free;
    logic                        issue;
    logic                        finish;
    logic                        stall;
    logic                        again;
    logic       [           4:0] hit;

    // Find other writes to the rows in flight
    always_comb begin
      bank_free = !(main_valid && (main_bank == ORD_BANK_W'(unsigned'(b)))) && !eng_we[b];
      hit[0] = (main_valid && (main_bank == ORD_BANK_W'(unsigned'(b))) && (main_row == next_q))
            || (eng_we[b] && (eng_row[b] == next_q));
      for (int unsigned k = 1; k <= 4; k++) begin
        hit[k] = (main_valid && (main_bank == ORD_BANK_W'(unsigned'(b))) && (main_row == row_q[k]))
              || (eng_we[b] && (eng_row[b] == row_q[k]));
      end
    end

    // Settle the oldest row
    // A row with no stale entry is done whatever was written since its read, because every
    // write since then placed a current entry.
    assign wreq[b]   = valid4_q && (stale_q != '0) && !dirty_q[4];
    assign we[b]     = wreq[b] && bank_free;
    assign waddr[b]  = row_q[4];
    assign wmask[b]  = stale_q;
    assign finish    = valid4_q && ((stale_q == '0) || (!dirty_q[4] && bank_free));
    assign stall     = valid4_q && !finish;
    assign again     = stall && dirty_q[4];

    // Read the next row while the lane flows
    assign issue     = re2[b] && gnt2[b];
    assign re2[b]    = enable && !done_q && !issued_q && !stall && !eng_re2[b];
    assign raddr2[b] = next_q;

    // Check the epochs of the row's entries
    always_comb begin
      for (int unsigned way = 0; way < ORD_WAYS; way++) begin
        sweep_book[b*ORD_WAYS+way] = tag_q[way].book;
        stale_d[way] = tag_q[way].valid && (tag_q[way].epoch != sweep_epoch[b*ORD_WAYS+way]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_q   <= '0;
        issued_q <= 1'b0;
        done_q   <= 1'b0;
        valid_q  <= '0;
        valid4_q <= 1'b0;
        dirty_q  <= '0;
        stale_q  <= '0;
        for (int unsigned k = 1; k <= 4; k++) begin
          row_q[k] <= '0;
        end
      end else if (stall) begin
        // Drop the younger reads and wait on the oldest row, or read it again
        valid_q    <= '0;
        valid4_q   <= !again;
        dirty_q[4] <= dirty_q[4] || hit[4];
        next_q     <= again ? row_q[4] : row_q[4] + 1'b1;
        issued_q   <= !again && (row_q[4] == LAST_ROW);
      end else begin
        valid_q  <= {valid_q[2:1], issue};
        valid4_q <= valid_q[3];
        dirty_q  <= {dirty_q[3:1] | hit[3:1], hit[0]};
        stale_q  <= stale_d;
        row_q[1] <= next_q;
        row_q[2] <= row_q[1];
        row_q[3] <= row_q[2];
        row_q[4] <= row_q[3];
        if (issue) begin
          next_q   <= next_q + 1'b1;
          issued_q <= next_q == LAST_ROW;
        end
        if (finish && (row_q[4] == LAST_ROW)) begin
          done_q <= 1'b1;
        end
        if (pass_now) begin
          done_q   <= 1'b0;
          issued_q <= 1'b0;
        end
      end
    end

    // Capture the row in the cycle its read returns
    always_ff @(posedge clk) begin
      for (int unsigned way = 0; way < ORD_WAYS; way++) begin
        // Only the fields of the stale check are kept from the entry
        /* verilator lint_off UNUSEDSIGNAL */
        gob_ord_entry_t entry;
        /* verilator lint_on UNUSEDSIGNAL */
        entry = rdata2[b][way*ORD_ENTRY_W+:ORD_ENTRY_W];
        tag_q[way].valid <= valid_q[2] && entry.valid;
        tag_q[way].epoch <= entry.epoch;
        tag_q[way].book  <= entry.book[BOOK_W-1:0];
      end
    end

    assign lane_done[b]   = done_q;
    assign row_done[b]    = finish;
    assign row_checked[b] = row_q[4];
  end

  // Check one stash entry a cycle, leaving the entries in motion to the engine
  // Merge the held stash write after the select, to keep its fan-out off the epoch lookup.
  assign stored_tag.valid = stash_stored[stash_idx_q].valid;
  assign stored_tag.epoch = stash_stored[stash_idx_q].epoch;
  assign stored_tag.book = stash_stored[stash_idx_q].book[BOOK_W-1:0];
  assign pend_tag.valid = stash_pend_entry.valid;
  assign pend_tag.epoch = stash_pend_entry.epoch;
  assign pend_tag.book = stash_pend_entry.book[BOOK_W-1:0];
  assign stash_tag = stash_pend_sel[stash_idx_q] ? pend_tag : stored_tag;

  assign sweep_book[STASH_LOOKUP] = stash_tag.book;
  assign stash_clr = enable && stash_tag.valid && !stash_reserved[stash_idx_q]
                  && (stash_tag.epoch != sweep_epoch[STASH_LOOKUP]);
  assign stash_idx = stash_idx_q;

  // End the pass with one whole round of the stash after the last row of every bank
  assign pass_now = enable && (&lane_done) && (stash_seen_q == STASH_W'(STASH_ENTRIES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_idx_q  <= '0;
      stash_seen_q <= '0;
      pass_done_q  <= 1'b0;
    end else begin
      pass_done_q <= pass_now;
      if (enable) begin
        stash_idx_q <= stash_idx_q + 1'b1;
      end
      if (!enable || !(&lane_done) || pass_now) begin
        stash_seen_q <= '0;
      end else begin
        stash_seen_q <= stash_seen_q + 1'b1;
      end
    end
  end

  assign pass_done = pass_done_q;

endmodule
