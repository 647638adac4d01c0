// Order table checks

module gob_ordtab_chk
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_done,
    input logic                         walking,
    input logic                         issue_valid,
    input logic                         s5_valid,
    input logic     [              3:0] s5_etype,
    input gob_exc_e                     exc,
    input logic                         lvl_valid,
    input logic                         main_ram_we,
    input logic     [   ORD_BANK_W-1:0] main_bank,
    input logic                         main_stash_we,
    input logic     [      STASH_W-1:0] main_stash_idx,
    input logic     [    ORD_BANKS-1:0] eng_we,
    input logic     [ MOTION_SLOTS-1:0] eng_stash_we,
    input logic     [      STASH_W-1:0] eng_stash_idx    [MOTION_SLOTS],
    input logic     [STASH_ENTRIES-1:0] stash_reserved,
    input logic     [        STASH_W:0] stash_used,
    input logic     [STASH_ENTRIES-1:0] stash_pend_sel,
    input logic     [    ORD_SLOTS-1:0] ram_match,
    input logic                         stash_hit,
    input logic     [    ORD_BANKS-1:0] hist_match,
    input logic     [    ORD_BANKS-1:0] sweep_we,
    input logic                         sweep_enable,
    input logic                         sweep_stash_clr,
    input logic     [    ORD_BANKS-1:0] sweep_row_done,
    input logic     [   ORD_ROW_AW-1:0] sweep_row_checked[   ORD_BANKS],
    input logic     [      STASH_W-1:0] sweep_stash_idx,
    input logic                         sweep_pass,
    input logic                         main_kick,
    input logic     [ MOTION_SLOTS-1:0] eng_kick,
    input logic     [ KICK_COUNT_W-1:0] stat_kick,
    input logic     [ MOTION_SLOTS-1:0] eng_drop
);

  logic        [ORD_ROW_AW-1:0] visit_next [ORD_BANKS];
  logic        [ ORD_BANKS-1:0] visit_all;
  logic        [   STASH_W-1:0] stash_next;
  int unsigned                  stash_seen;
  int unsigned                  kicks_now;

  assign kicks_now = unsigned'($countones({main_kick, eng_kick}));

  // Walk first, then traffic
  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_no_issue_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !issue_valid);
  a_walk_writes_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> (!main_ram_we && !main_stash_we && (eng_we == '0)));

  // One writer per bank and per stash entry
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_bank
    a_engine_leaves_main_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      (main_ram_we && eng_we[b]) |-> (main_bank != ORD_BANK_W'(unsigned'(b))));
  end

  for (genvar m = 0; m < MOTION_SLOTS; m++) begin : g_motion
    a_engine_leaves_main_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      (main_stash_we && eng_stash_we[m]) |-> (main_stash_idx != eng_stash_idx[m]));
    for (genvar other = m + 1; other < MOTION_SLOTS; other++) begin : g_other
      a_engine_entries_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
        (eng_stash_we[m] && eng_stash_we[other]) |-> (eng_stash_idx[m] != eng_stash_idx[other]));
    end
  end

  // Stash bounds
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unsigned'($countones(
      stash_reserved
  )) <= MOTION_SLOTS);
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stash_used) <= STASH_ENTRIES);

  // Hold at most one main stash write, for exactly one cycle
  a_pend_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stash_pend_sel));
  a_pend_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) (stash_pend_sel != '0) == $past(
      main_stash_we
  ));

  // Outcome of every slot
  a_outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n) s5_valid |-> !$isunknown({exc, lvl_valid}));
  a_reject_has_no_level_op :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> (exc == EXC_NONE));
  a_full_is_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    (exc == EXC_TABLE_FULL) |-> (s5_etype == EV_ADD));

  // The sweeper takes only a bank that nobody else writes
  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_sweep_bank
    a_sweep_leaves_busy_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      sweep_we[b] |-> (!(main_ram_we && (main_bank == ORD_BANK_W'(unsigned'(b)))) && !eng_we[b]));
  end

  // Every kick is counted, in the cycle after it
  a_kicks_fit :
  assert property (@(posedge clk) disable iff (!rst_n) kicks_now <= CYCLE_KICKS);
  a_kick_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (32'(stat_kick) == $past(
      kicks_now
  )));

  // Each bank's rows are checked in order, the stash one entry a cycle, and the pass pulse
  // comes only after every row of every bank and a whole round of the stash since the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_all  <= '0;
      stash_next <= '0;
      stash_seen <= 0;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        visit_next[b] <= '0;
      end
    end else begin
      if (sweep_enable) begin
        stash_next <= stash_next + 1'b1;
      end
      stash_seen <= (sweep_enable && (&visit_all)) ? stash_seen + 1 : 0;
      for (int unsigned b = 0; b < ORD_BANKS; b++) begin
        if (sweep_row_done[b]) begin
          visit_next[b] <= visit_next[b] + 1'b1;
          if (32'(visit_next[b]) == ORD_ROWS - 1) begin
            visit_all[b] <= 1'b1;
          end
        end
      end
      if (sweep_pass) begin
        visit_all <= '0;
      end
    end
  end

  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_sweep_order
    a_sweep_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      sweep_row_done[b] |-> (sweep_row_checked[b] == visit_next[b]));
    a_sweep_lane_waits :
    assert property (@(posedge clk) disable iff (!rst_n) visit_all[b] |-> !sweep_row_done[b]);
  end

  a_sweep_stash_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_enable |-> (sweep_stash_idx == stash_next));
  a_sweep_pass_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_pass |-> ((&visit_all) && (stash_seen >= STASH_ENTRIES)));

  // A key lives in one place, except a victim kicked in the last two cycles
  a_one_bank_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_match));
  a_moved_entry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (|hist_match) |-> ($onehot(
      hist_match
  ) && (ram_match == '0) && !stash_hit));

  // Cover a full stash, entries found in two ways and two engine writes
  c_stash_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(stash_used) == STASH_ENTRIES);
  c_sweep_clears_row :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_we != '0);
  c_sweep_clears_banks :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(sweep_we));
  c_sweep_clears_stash :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_stash_clr);
  c_moved_entry_found :
  cover property (@(posedge clk) disable iff (!rst_n) |hist_match);
  c_kicked_entry_twice :
  cover property (@(posedge clk) disable iff (!rst_n) (ram_match != '0) && stash_hit);
  c_sweep_pass :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_pass);
  c_engine_drops_stale :
  cover property (@(posedge clk) disable iff (!rst_n) eng_drop != '0);
  c_three_kicks :
  cover property (@(posedge clk) disable iff (!rst_n) kicks_now == CYCLE_KICKS);
  c_two_engine_writes :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(eng_we));

endmodule
