// Far store main path

module gob_far_main
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          gob_pipe_if.unit pipe,
          gob_far_if.far   far,

    // Main copy reads
    output logic                     ram_re,
    output far_row_t                 ram_raddr[FAR_BANKS],
    input  logic     [FAR_ROW_W-1:0] ram_rdata[FAR_BANKS],

    // Writes of this cycle and the last two, newest in hist1
    input gob_far_write_t now_write[FAR_BANKS],
    input gob_far_write_t hist1[FAR_BANKS],
    input gob_far_write_t hist2[FAR_BANKS],

    // Engine writes waiting in the bank buffers and the one chosen last cycle
    input gob_far_write_t pending  [FAR_BANKS][WBUF_DEPTH],
    input gob_far_claim_t eng_claim,

    // Slot in S10 and its candidate rows, the plan of the slot in S11 and its write
    output logic           s10_rd,
    output far_row_t       s10_rows[FAR_BANKS],
    output logic           s9_rd,
    output far_row_t       s9_rows [FAR_BANKS],
    output gob_far_loc_t   plan_loc,
    output gob_far_claim_t write,

    // Count change of the slot in S12
    output logic count_valid,
    output logic count_up
);

  // Candidate rows from S7 to S10
  logic                                    rd_s8;
  logic                                    rd_s9;
  logic                                    rd_s10;
  far_row_t                                rows_s8    [FAR_BANKS];
  far_row_t                                rows_s9    [FAR_BANKS];
  far_row_t                                rows_s10   [FAR_BANKS];
  far_row_t                                rows_s11   [FAR_BANKS];

  gob_far_entry_t                          view       [FAR_SLOTS];
  logic           [         FAR_SLOTS-1:0] match;
  logic           [         FAR_SLOTS-1:0] free;
  logic                                    hit;
  logic           [        FAR_BANK_W-1:0] hit_bank;
  logic           [         FAR_WAY_W-1:0] hit_way;
  gob_level_t                              hit_level;
  logic           [FAR_BANK_W+FAR_WAY_W:0] choice;

  // Overlay selects and key matches of S10, found in S9
  logic           [         FAR_SLOTS-1:0] sel1_q;
  logic           [         FAR_SLOTS-1:0] sel2_q;
  logic           [         FAR_BANKS-1:0] match1_q;
  logic           [         FAR_BANKS-1:0] match2_q;
  logic           [         FAR_BANKS-1:0] same_row_q;
  logic                                    same_key_q;
  logic           [         FAR_SLOTS-1:0] plan_here;

  // S10 decision held for S11
  logic                                    rd_s11;
  logic                                    hit_s11;
  logic                                    free_s11;
  logic           [        FAR_BANK_W-1:0] bank_s11;
  logic           [         FAR_WAY_W-1:0] way_s11;
  logic                                    keep;
  gob_far_claim_t                          plan;
  logic                                    claims;

  // Hash the key of the slot in S7
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_s8  <= 1'b0;
      rd_s9  <= 1'b0;
      rd_s10 <= 1'b0;
      rd_s11 <= 1'b0;
    end else begin
      rd_s8  <= far.rd;
      rd_s9  <= rd_s8;
      rd_s10 <= rd_s9;
      rd_s11 <= rd_s10;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      rows_s8[bank] <= far_hash(
          FAR_BANK_W'(bank), far_key(pipe.s[7].book, pipe.s[7].side, pipe.s[7].offset)
      );
      rows_s9[bank] <= rows_s8[bank];
      rows_s10[bank] <= rows_s9[bank];
      rows_s11[bank] <= rows_s10[bank];
    end
  end

  // Read the four candidate rows in S8
  assign ram_re = rd_s8;
  assign ram_raddr = rows_s8;

  // Find in S9 which writes the S10 overlay will take and whether they hold the slot's level
  // The RAM data arrives late in S10, so only its own compare stays there and the level mux
  // that follows does not wait for the overlay.
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        sel1_q[bank*FAR_WAYS+way] <= now_write[bank].valid && now_write[bank].row == rows_s9[bank]
                                     && now_write[bank].mask[way];
        sel2_q[bank*FAR_WAYS+way] <= hist1[bank].valid && hist1[bank].row == rows_s9[bank]
                                     && hist1[bank].mask[way];
      end
      match1_q[bank] <= far_match(
          now_write[bank].entry, pipe.s[9].book, pipe.s[9].side, pipe.s[9].offset, pipe.s[9].epoch
      );
      match2_q[bank] <= far_match(
          hist1[bank].entry, pipe.s[9].book, pipe.s[9].side, pipe.s[9].offset, pipe.s[9].epoch
      );
      same_row_q[bank] <= rows_s10[bank] == rows_s9[bank];
    end
    same_key_q <= pipe.s[10].book == pipe.s[9].book && pipe.s[10].side == pipe.s[9].side
                  && pipe.s[10].offset == pipe.s[9].offset && pipe.s[10].epoch == pipe.s[9].epoch;
  end

  // Bring every candidate entry up to date in S10
  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        far_slot_t      slot;
        gob_far_entry_t entry;
        logic           found;
        logic           taken;

        slot = far_slot_t'(bank * FAR_WAYS + way);
        entry = far_way(ram_rdata[bank], way);
        found =
            far_match(entry, pipe.s[10].book, pipe.s[10].side, pipe.s[10].offset, pipe.s[10].epoch);
        taken = 1'b0;

        plan_here[slot] = plan.valid && plan.bank == FAR_BANK_W'(bank) && same_row_q[bank]
                       && plan.mask[way];
        if (sel2_q[slot]) begin
          entry = hist2[bank].entry;
          found = match2_q[bank];
        end
        if (sel1_q[slot]) begin
          entry = hist1[bank].entry;
          found = match1_q[bank];
        end
        if (plan_here[slot]) begin
          entry = plan.entry;
          found = same_key_q && keep;
          taken = 1'b1;
        end
        for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
          if (pending[bank][index].valid && pending[bank][index].row == rows_s10[bank]
              && pending[bank][index].mask[way]) begin
            taken = 1'b1;
          end
        end
        if (far_covers(eng_claim, bank, rows_s10[bank], way)) begin
          taken = 1'b1;
        end

        view[slot]  = entry;
        match[slot] = found;
        free[slot]  = !taken && far_free(entry, pipe.s[10].book, pipe.s[10].epoch);
      end
    end
  end

  // Find the level, else choose a slot for it
  // The level is taken from its one matching slot by an AND-OR, so the level path does not wait
  // for the slot number.
  assign {hit, hit_bank, hit_way} = far_find(match);

  always_comb begin
    hit_level = '0;
    for (int unsigned slot = 0; slot < FAR_SLOTS; slot++) begin
      if (match[slot]) begin
        hit_level = hit_level | view[slot].level;
      end
    end
  end

  assign choice    = far_choose(free);

  assign far.hit   = rd_s10 && hit;
  assign far.value = rd_s10 ? hit_level : '0;
  assign s10_rd    = rd_s10;
  assign s10_rows  = rows_s10;
  assign s9_rd     = rd_s9;
  assign s9_rows   = rows_s9;

  // Hold the decision for the write
  always_ff @(posedge clk) begin
    hit_s11  <= hit;
    free_s11 <= choice[FAR_BANK_W+FAR_WAY_W];
    bank_s11 <= hit ? hit_bank : choice[FAR_WAY_W+:FAR_BANK_W];
    way_s11  <= hit ? hit_way : choice[FAR_WAY_W-1:0];
  end

  // Plan of the slot in S11, taken as done by younger slots whether or not it writes
  // The write enable comes late in S11 from the side stage, so S10 counts the planned slot as
  // taken instead of waiting for it. A phantom plan only makes a younger slot choose another.
  assign keep   = far.new_level.count != '0;
  assign claims = rd_s11 && (hit_s11 || (keep && free_s11));

  always_comb begin
    plan               = '0;
    plan.valid         = claims;
    plan.bank          = bank_s11;
    plan.row           = rows_s11[bank_s11];
    plan.mask          = '0;
    plan.mask[way_s11] = 1'b1;
    if (keep) begin
      plan.entry.valid  = 1'b1;
      plan.entry.epoch  = pipe.s[11].epoch;
      plan.entry.book   = pipe.s[11].book;
      plan.entry.side   = pipe.s[11].side;
      plan.entry.offset = pipe.s[11].offset;
      plan.entry.level  = far.new_level;
    end
  end

  assign plan_loc.valid = plan.valid;
  assign plan_loc.bank  = plan.bank;
  assign plan_loc.row   = plan.row;
  assign plan_loc.mask  = plan.mask;

  // Write at S11, or drop the level when no slot was free
  always_comb begin
    write       = plan;
    write.valid = claims && far.wr;
  end

  assign far.full = far.wr && rd_s11 && !hit_s11 && keep && !free_s11;

  // Count the far levels added and removed, applied from S12
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
      count_up    <= 1'b0;
    end else begin
      count_valid <= write.valid && (hit_s11 != keep);
      count_up    <= !hit_s11;
    end
  end

endmodule
