// Order table

module gob_ordtab
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           gob_pipe_if.unit     pipe,
           gob_book_if.reader   book,
           gob_bookst_if.ordtab bookst,
           gob_ord_if.ordtab    ord,
           gob_stat_if.ordtab   stat,
    output logic                init_done
);

  localparam int unsigned FLIGHT = 4;
  localparam int unsigned YOUNGER = 3;

  // Bank ports
  logic              [    ORD_BANKS-1:0] bank_re;
  logic              [   ORD_ROW_AW-1:0] bank_raddr        [    ORD_BANKS];
  logic              [        ROW_W-1:0] bank_rdata        [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] bank_re2;
  logic              [   ORD_ROW_AW-1:0] bank_raddr2       [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] bank_gnt2;
  logic              [    ORD_BANKS-1:0] eng_re2;
  logic              [   ORD_ROW_AW-1:0] eng_raddr2        [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] eng_gnt2;
  logic              [        ROW_W-1:0] bank_rdata2       [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] bank_we;
  logic              [   ORD_ROW_AW-1:0] bank_waddr        [    ORD_BANKS];
  logic              [        ROW_W-1:0] bank_wdata        [    ORD_BANKS];
  logic              [     ORD_WAYS-1:0] bank_wmask        [    ORD_BANKS];

  // Initialization walk
  logic                                  walking_q;
  logic              [   ORD_ROW_AW-1:0] walk_row_q;
  logic                                  init_done_q;

  // Lookup pipeline, S1 to S4
  logic                                  look_s1;
  logic              [   ORD_ROW_AW-1:0] rows_s1           [    ORD_BANKS];
  logic              [   ORD_ROW_AW-1:0] rows_s2           [    ORD_BANKS];
  logic              [   ORD_ROW_AW-1:0] rows_s3           [    ORD_BANKS];
  logic              [   ORD_ROW_AW-1:0] rows_s4           [    ORD_BANKS];
  gob_ord_entry_t                        ram_entry         [    ORD_SLOTS];
  logic              [    ORD_SLOTS-1:0] ram_match;
  logic              [    ORD_SLOTS-1:0] ram_free;
  gob_ord_loc_t                          look_loc;
  gob_ord_entry_t                        look_entry;
  logic                                  look_any;
  gob_ord_loc_t                          look_loc_s4;
  gob_ord_entry_t                        look_entry_s4;
  logic              [    ORD_SLOTS-1:0] look_free_s4;

  // Stash
  logic                                  stash_hit;
  logic              [      STASH_W-1:0] stash_hit_idx;
  gob_ord_entry_t                        stash_hit_entry;
  logic                                  stash_free_any;
  logic              [      STASH_W-1:0] stash_free_idx;
  gob_ord_entry_t                        stash_entries     [STASH_ENTRIES];
  gob_ord_entry_t                        stash_stored      [STASH_ENTRIES];
  logic              [STASH_ENTRIES-1:0] stash_pend_sel;
  gob_ord_entry_t                        stash_pend_entry;
  logic              [STASH_ENTRIES-1:0] stash_reserved;
  logic              [        STASH_W:0] stash_used;

  // S3 victim candidate
  logic              [   ORD_SLOT_W-1:0] victim_pick_q;
  logic              [   ORD_SLOT_W-1:0] victim_slot_s4;
  gob_ord_entry_t                        victim_entry_s4;

  // Main table write
  logic                                  main_ram_we;
  logic              [   ORD_BANK_W-1:0] main_bank;
  logic              [   ORD_ROW_AW-1:0] main_row;
  logic                                  main_way;
  gob_ord_entry_t                        main_entry;
  logic                                  main_stash_we;
  logic              [      STASH_W-1:0] main_stash_idx;
  gob_ord_entry_t                        main_stash_entry;
  logic                                  main_kick;
  logic                                  intent_valid;
  logic              [   ORD_BANK_W-1:0] intent_bank;
  logic              [   ORD_ROW_AW-1:0] intent_row;
  logic                                  intent_kick;

  // Locate and epoch of each book, learned at S3
  gob_book_key_t                         book_key          [    NUM_BOOKS];
  logic                                  learn_s3;

  // Engine
  logic              [ MOTION_SLOTS-1:0] eng_stash_we;
  logic              [      STASH_W-1:0] eng_stash_idx     [ MOTION_SLOTS];
  gob_ord_entry_t                        eng_stash_entry   [ MOTION_SLOTS];
  logic                                  eng_res_set;
  logic              [      STASH_W-1:0] eng_res_set_idx;
  logic              [STASH_ENTRIES-1:0] eng_res_clr;
  logic              [    ORD_BANKS-1:0] eng_we;
  logic              [   ORD_ROW_AW-1:0] eng_row           [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] eng_way;
  gob_ord_entry_t                        eng_entry         [    ORD_BANKS];
  logic              [ MOTION_SLOTS-1:0] eng_kick;
  logic              [      YOUNGER-1:0] younger_valid;
  logic              [   ORDER_ID_W-1:0] younger_id        [      YOUNGER];
  logic              [       FLIGHT-1:0] flight_valid;
  logic              [       FLIGHT-1:0] next_flight_valid;
  logic              [   ORDER_ID_W-1:0] next_flight_id    [       FLIGHT];
  logic              [   ORDER_ID_W-1:0] flight_id         [       FLIGHT];
  logic              [      ENG_LOG-1:0] eng_log_valid;
  gob_ord_slot_loc_t                     eng_log_loc       [      ENG_LOG];
  gob_ord_slot_loc_t                     eng_loc           [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] eng_hist1_valid_q;
  gob_ord_slot_loc_t                     eng_hist1_loc_q   [    ORD_BANKS];
  gob_ord_entry_t                        eng_hist1_entry_q [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] eng_hist2_valid_q;
  gob_ord_slot_loc_t                     eng_hist2_loc_q   [    ORD_BANKS];
  gob_ord_entry_t                        eng_hist2_entry_q [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] hist_match;

  // Sweeper
  logic              [    ORD_BANKS-1:0] sweep_re2;
  logic              [   ORD_ROW_AW-1:0] sweep_raddr2      [    ORD_BANKS];
  logic              [    ORD_BANKS-1:0] sweep_wreq;
  logic              [    ORD_BANKS-1:0] sweep_we;
  logic              [   ORD_ROW_AW-1:0] sweep_waddr       [    ORD_BANKS];
  logic              [     ORD_WAYS-1:0] sweep_wmask       [    ORD_BANKS];
  logic                                  sweep_stash_clr;
  logic              [      STASH_W-1:0] sweep_stash_idx;
  logic                                  sweep_pass;
  gob_sweep_rec_t                        sweep_log         [    SWEEP_LOG];
  logic              [ KICK_COUNT_W-1:0] kicks_now;

  // Zero all rows after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q   <= 1'b1;
      walk_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == ORD_ROW_AW'(ORD_ROWS - 1)) begin
        walking_q   <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // Hash the locate and order ID of the issued slot
  assign look_s1   = pipe.s[1].valid && (pipe.s[1].kind == SLOT_EVENT);

  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_bank
    gob_ordtab_hash #(
        .BANK(b)
    ) u_hash (
        .locate  (pipe.s[1].evt.locate),
        .order_id(pipe.s[1].evt.order_id),
        .row     (rows_s1[b])
    );

    assign bank_re[b]    = look_s1;
    assign bank_raddr[b] = rows_s1[b];

    // Give the second port to the engine first, then to the sweeper
    assign bank_re2[b]    = eng_re2[b] || sweep_re2[b];
    assign bank_raddr2[b] = eng_re2[b] ? eng_raddr2[b] : sweep_raddr2[b];
    assign eng_gnt2[b]    = bank_gnt2[b] && eng_re2[b];

    gob_ram_1r1w #(
        .DEPTH   (ORD_ROWS),
        .WIDTH   (ROW_W),
        .LANES   (ORD_WAYS),
        .READ2   (1'b1),
        .SUBBANKS(ORD_SUBBANKS)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (bank_re[b]),
        .raddr (bank_raddr[b]),
        .rdata (bank_rdata[b]),
        .re2   (bank_re2[b]),
        .raddr2(bank_raddr2[b]),
        .gnt2  (bank_gnt2[b]),
        .rdata2(bank_rdata2[b]),
        .we    (bank_we[b]),
        .waddr (bank_waddr[b]),
        .wdata (bank_wdata[b]),
        .wmask (bank_wmask[b])
    );

    // Pick the writer of the bank: walk, main slot or engine
    always_comb begin
      bank_we[b]    = 1'b0;
      bank_waddr[b] = main_row;
      bank_wdata[b] = {ORD_WAYS{main_entry}};
      bank_wmask[b] = ORD_WAYS'(1'b1) << main_way;
      if (walking_q) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = walk_row_q;
        bank_wdata[b] = '0;
        bank_wmask[b] = '1;
      end else if (main_ram_we && (main_bank == ORD_BANK_W'(unsigned'(b)))) begin
        bank_we[b] = 1'b1;
      end else if (eng_we[b]) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = eng_row[b];
        bank_wdata[b] = {ORD_WAYS{eng_entry[b]}};
        bank_wmask[b] = ORD_WAYS'(1'b1) << eng_way[b];
      end else if (sweep_wreq[b]) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = sweep_waddr[b];
        bank_wdata[b] = '0;
        bank_wmask[b] = sweep_wmask[b];
      end
    end
  end

  // Carry the rows to S4
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      rows_s2[b] <= rows_s1[b];
      rows_s3[b] <= rows_s2[b];
      rows_s4[b] <= rows_s3[b];
    end
  end

  // Compare the bucket entries with book and epoch in S3
  always_comb begin
    for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
      ram_entry[s] = bank_rdata[s/ORD_WAYS][(s%ORD_WAYS)*ORD_ENTRY_W+:ORD_ENTRY_W];
      ram_match[s] = ram_entry[s].valid
                  && (ram_entry[s].order_id == pipe.s[3].evt.order_id)
                  && (ram_entry[s].book == book_field(book.book)) &&
          (ram_entry[s].epoch == bookst.epoch_s3);
      ram_free[s] = !ram_entry[s].valid ||
          ((ram_entry[s].book == book_field(book.book)) && (ram_entry[s].epoch != bookst.epoch_s3));
    end
  end

  // Match the engine writes made while this slot was in S1, which neither its bank read nor
  // its stash compare can see
  always_comb begin
    for (int unsigned f = 0; f < ORD_BANKS; f++) begin
      hist_match[f] = eng_hist2_valid_q[f] && eng_hist2_entry_q[f].valid
                   && (eng_hist2_entry_q[f].order_id == pipe.s[3].evt.order_id)
                   && (eng_hist2_entry_q[f].book == book_field(book.book)) &&
          (eng_hist2_entry_q[f].epoch == bookst.epoch_s3);
    end
  end

  // Select the hit. A victim kicked to the stash in the last two cycles also matches its old
  // bank slot with the same content, so the stash location wins.
  always_comb begin
    logic [ORD_ENTRY_W-1:0] look_bits;
    look_loc  = '0;
    look_bits = '0;
    for (int unsigned s = 0; s < ORD_SLOTS; s++) begin
      if (ram_match[s]) begin
        look_loc.bank = ORD_BANK_W'(s / ORD_WAYS);
        look_loc.way  = 1'(s % ORD_WAYS);
      end
      look_bits = look_bits | (ram_match[s] ? ORD_ENTRY_W'(ram_entry[s]) : '0);
    end
    look_loc.row = rows_s3[look_loc.bank];
    for (int unsigned f = 0; f < ORD_BANKS; f++) begin
      if (hist_match[f]) begin
        look_loc.bank = eng_hist2_loc_q[f].bank;
        look_loc.row  = eng_hist2_loc_q[f].row;
        look_loc.way  = eng_hist2_loc_q[f].way;
        look_bits     = look_bits | ORD_ENTRY_W'(eng_hist2_entry_q[f]);
      end
    end
    if (stash_hit) begin
      look_loc.in_stash  = 1'b1;
      look_loc.stash_idx = stash_hit_idx;
      look_bits          = look_bits | ORD_ENTRY_W'(stash_hit_entry);
    end

    // Take the compared fields from the slot, because every hit holds exactly those, and the
    // match selects then drive only the side, price and quantity
    look_any            = (ram_match != '0) || (hist_match != '0) || stash_hit;
    look_entry          = look_bits;
    look_entry.valid    = look_any;
    look_entry.epoch    = look_any ? bookst.epoch_s3 : '0;
    look_entry.book     = look_any ? book_field(book.book) : '0;
    look_entry.order_id = look_any ? pipe.s[3].evt.order_id : '0;
  end

  // Register the lookup and a victim candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_loc_s4     <= '0;
      look_entry_s4   <= '0;
      look_free_s4    <= '0;
      victim_pick_q   <= '0;
      victim_slot_s4  <= '0;
      victim_entry_s4 <= '0;
    end else begin
      look_loc_s4     <= look_loc;
      look_entry_s4   <= look_entry;
      look_free_s4    <= ram_free;
      victim_pick_q   <= victim_pick_q + 1'b1;
      victim_slot_s4  <= victim_pick_q;
      victim_entry_s4 <= ram_entry[victim_pick_q];
    end
  end

  // Stash CAM
  gob_ordtab_stash u_stash (
      .clk        (clk),
      .rst_n      (rst_n),
      .look_id    (pipe.s[3].evt.order_id),
      .look_book  (book.book),
      .look_epoch (bookst.epoch_s3),
      .look_hit   (stash_hit),
      .look_idx   (stash_hit_idx),
      .look_entry (stash_hit_entry),
      .free_any   (stash_free_any),
      .free_idx   (stash_free_idx),
      .main_we    (main_stash_we),
      .main_idx   (main_stash_idx),
      .main_entry (main_stash_entry),
      .eng_we     (eng_stash_we),
      .eng_idx    (eng_stash_idx),
      .eng_entry  (eng_stash_entry),
      .res_set    (eng_res_set),
      .res_set_idx(eng_res_set_idx),
      .res_clr    (eng_res_clr),
      .sweep_clr  (sweep_stash_clr),
      .sweep_idx  (sweep_stash_idx),
      .entries    (stash_entries),
      .stored     (stash_stored),
      .pend_sel   (stash_pend_sel),
      .pend_entry (stash_pend_entry),
      .reserved   (stash_reserved),
      .used       (stash_used)
  );

  // S4 forwarding and S5 resolve
  gob_ordtab_resolve u_resolve (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe          (pipe),
      .book          (book),
      .look_loc      (look_loc_s4),
      .look_entry    (look_entry_s4),
      .look_free     (look_free_s4),
      .look_rows     (rows_s4),
      .victim_slot   (victim_slot_s4),
      .victim_entry  (victim_entry_s4),
      .younger_valid (younger_valid),
      .younger_id    (younger_id),
      .stash_free_any(stash_free_any),
      .stash_free_idx(stash_free_idx),
      .eng_log_valid (eng_log_valid),
      .eng_log_loc   (eng_log_loc),
      .sweep_log     (sweep_log),
      .ram_we        (main_ram_we),
      .ram_bank      (main_bank),
      .ram_row       (main_row),
      .ram_way       (main_way),
      .ram_entry     (main_entry),
      .stash_we      (main_stash_we),
      .stash_idx     (main_stash_idx),
      .stash_entry   (main_stash_entry),
      .kick          (main_kick),
      .intent_valid  (intent_valid),
      .intent_bank   (intent_bank),
      .intent_row    (intent_row),
      .intent_kick   (intent_kick),
      .ord           (ord)
  );

  // Learn each book's locate and epoch from its slots at S3. Every entry was written by a slot
  // that passed S3 first, so the engine rehashes it with the locate it was hashed with, and an
  // entry whose epoch differs from the copy is stale for certain.
  assign learn_s3 = pipe.s[3].valid && (pipe.s[3].kind == SLOT_EVENT) && book.tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NUM_BOOKS; k++) begin
        book_key[k] <= '0;
      end
    end else if (learn_s3) begin
      book_key[book.book].locate <= pipe.s[3].evt.locate;
      book_key[book.book].epoch  <= bookst.epoch_s3;
    end
  end

  // Collect the keys of the slots behind the S4 victim
  always_comb begin
    for (int unsigned k = 0; k < YOUNGER; k++) begin
      younger_valid[k] = pipe.s[k+1].valid && (pipe.s[k+1].kind == SLOT_EVENT);
      younger_id[k]    = pipe.s[k+1].evt.order_id;
    end
  end

  // Collect the keys the engine must leave alone, S2 to S5, and the same a cycle ahead. The
  // slot in S1 is left out to keep the issue mux off the write path, and finds a moved entry
  // through the write history.
  always_comb begin
    for (int unsigned k = 0; k < FLIGHT; k++) begin
      flight_valid[k]      = pipe.s[k+2].valid && (pipe.s[k+2].kind == SLOT_EVENT);
      flight_id[k]         = pipe.s[k+2].evt.order_id;
      next_flight_valid[k] = pipe.s[k+1].valid && (pipe.s[k+1].kind == SLOT_EVENT);
      next_flight_id[k]    = pipe.s[k+1].evt.order_id;
    end
  end

  // Displacement engine
  gob_ordtab_engine #(
      .FLIGHT(FLIGHT)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (init_done_q),
      .stash_entry      (stash_entries),
      .stash_stored     (stash_stored),
      .stash_pend_sel   (stash_pend_sel),
      .stash_pend_entry (stash_pend_entry),
      .stash_reserved   (stash_reserved),
      .stash_we         (eng_stash_we),
      .stash_idx        (eng_stash_idx),
      .stash_wentry     (eng_stash_entry),
      .res_set          (eng_res_set),
      .res_set_idx      (eng_res_set_idx),
      .res_clr          (eng_res_clr),
      .re2              (eng_re2),
      .raddr2           (eng_raddr2),
      .gnt2             (eng_gnt2),
      .rdata2           (bank_rdata2),
      .book_key         (book_key),
      .main_valid       (intent_valid),
      .main_bank        (intent_bank),
      .main_row         (intent_row),
      .main_kick        (intent_kick),
      .sweep_valid      (sweep_we),
      .sweep_row        (sweep_waddr),
      .flight_valid     (flight_valid),
      .flight_id        (flight_id),
      .next_flight_valid(next_flight_valid),
      .next_flight_id   (next_flight_id),
      .eng_we           (eng_we),
      .eng_row          (eng_row),
      .eng_way          (eng_way),
      .eng_entry        (eng_entry),
      .kick             (eng_kick)
  );

  // Log engine writes for the claims of younger slots
  always_comb begin
    for (int unsigned b = 0; b < ORD_BANKS; b++) begin
      eng_loc[b].bank = ORD_BANK_W'(b);
      eng_loc[b].row  = eng_row[b];
      eng_loc[b].way  = eng_way[b];
    end
  end

  // Keep the entries the engine wrote in the last two cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_hist1_valid_q <= '0;
      eng_hist2_valid_q <= '0;
      for (int unsigned f = 0; f < ORD_BANKS; f++) begin
        eng_hist1_loc_q[f]   <= '0;
        eng_hist1_entry_q[f] <= '0;
        eng_hist2_loc_q[f]   <= '0;
        eng_hist2_entry_q[f] <= '0;
      end
    end else begin
      eng_hist1_valid_q <= eng_we;
      eng_hist2_valid_q <= eng_hist1_valid_q;
      for (int unsigned f = 0; f < ORD_BANKS; f++) begin
        eng_hist1_loc_q[f]   <= eng_loc[f];
        eng_hist1_entry_q[f] <= eng_entry[f];
        eng_hist2_loc_q[f]   <= eng_hist1_loc_q[f];
        eng_hist2_entry_q[f] <= eng_hist1_entry_q[f];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_log_valid <= '0;
      for (int unsigned k = 0; k < ENG_LOG; k++) begin
        eng_log_loc[k] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        eng_log_valid[b] <= eng_we[b];
        eng_log_loc[b]   <= eng_loc[b];
      end
      for (int unsigned k = ORD_BANKS; k < ENG_LOG; k++) begin
        eng_log_valid[k] <= eng_log_valid[k-ORD_BANKS];
        eng_log_loc[k]   <= eng_log_loc[k-ORD_BANKS];
      end
    end
  end

  // Log sweeper clears for the victim check, as the engine writes are
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SWEEP_LOG; k++) begin
        sweep_log[k] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        sweep_log[b].valid <= sweep_we[b];
        sweep_log[b].bank  <= ORD_BANK_W'(b);
        sweep_log[b].row   <= sweep_waddr[b];
        sweep_log[b].ways  <= sweep_wmask[b];
      end
      for (int unsigned k = ORD_BANKS; k < SWEEP_LOG; k++) begin
        sweep_log[k] <= sweep_log[k-ORD_BANKS];
      end
    end
  end

  // Count the kicks of each cycle, the engine keeps them within what the counter adds
  assign kicks_now = KICK_COUNT_W'(unsigned'($countones({main_kick, eng_kick})));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.kick <= '0;
    end else begin
      stat.kick <= kicks_now;
    end
  end

  assign stat.stash_used = stash_used;

  // Stale-epoch sweeper
  gob_ordtab_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (init_done_q),
      .eng_re2         (eng_re2),
      .re2             (sweep_re2),
      .raddr2          (sweep_raddr2),
      .gnt2            (bank_gnt2),
      .rdata2          (bank_rdata2),
      .main_valid      (intent_valid),
      .main_bank       (intent_bank),
      .main_row        (intent_row),
      .eng_we          (eng_we),
      .eng_row         (eng_row),
      .wreq            (sweep_wreq),
      .we              (sweep_we),
      .waddr           (sweep_waddr),
      .wmask           (sweep_wmask),
      .stash_stored    (stash_stored),
      .stash_pend_sel  (stash_pend_sel),
      .stash_pend_entry(stash_pend_entry),
      .stash_reserved  (stash_reserved),
      .stash_clr       (sweep_stash_clr),
      .stash_idx       (sweep_stash_idx),
      .sweep_book      (bookst.sweep_book),
      .sweep_epoch     (bookst.sweep_epoch),
      .pass_done       (sweep_pass)
  );

  assign bookst.sweep_pass = sweep_pass;

endmodule
