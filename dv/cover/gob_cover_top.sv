// Cover points of the slot pipeline and the ports

module gob_cover_top
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [511:0] m_axis_tdata,

    input gob_slot_t       slot       [1:STAGES],
    input logic      [2:0] lvl_fwd_sel,

    input logic               book_tracked,
    input logic               book_gap,
    input logic [PRICE_W-1:0] book_base,

    input logic       level_valid,
    input gob_level_t level_new,

    input logic                   view_valid,
    input logic      [       1:0] view_side_mask,
    input logic      [BOOK_W-1:0] view_book,
    input gob_view_t              view_side     [2],

    input gob_state_e state_s12,

    input logic upd_sent,
    input logic upd_direct,
    input logic stall_clear_wait,

    input logic                dir_req,
    input logic                dir_we,
    input logic                dir_ack,
    input logic [LOCATE_W-1:0] dir_locate,

    input logic              ctl_req,
    input logic              ctl_mark_stale,
    input logic              ctl_ack,
    input logic [BOOK_W-1:0] ctl_book,

    input logic [            1:0] claim_gnt,
    input logic [   PARK_Q_W-1:0] claim_queue  [2],
    input logic [PARK_QUEUES-1:0] claim_release,

    input logic sweep_pass
);

  localparam int unsigned SIDE_KEYS = 2 * NUM_BOOKS;
  localparam int unsigned HOLD_CYCLES = 10000;
  localparam int unsigned EPOCH_LIMIT = 15;
  localparam int unsigned LONG_RUN = 8;

  typedef enum int unsigned {
    CAUSE_PRICE_RANGE,
    CAUSE_LEVEL_OVERFLOW,
    CAUSE_FAR_FULL,
    CAUSE_COMMAND,
    CAUSES
  } cause_e;

  gob_update_t                   beat;
  logic                          applied              [ 1:STAGES];
  logic                          removal              [ 1:STAGES];

  // Last published best of each book side, as an offset from the book's base
  logic                          best_known           [SIDE_KEYS];
  logic        [    PRICE_W-1:0] best_offset          [SIDE_KEYS];
  logic        [    PRICE_W-1:0] base_of              [NUM_BOOKS];

  logic                          top_removal;
  logic        [           31:0] run_length;
  logic        [     BOOK_W-1:0] run_book;
  logic                          run_side;
  logic                          level_emptied_s12;

  logic        [           31:0] held_cycles;
  logic        [     BOOK_W-1:0] last_gap_book;
  logic                          rst_q;
  logic                          in_flight_q;
  logic                          output_held_q;

  bit                            seen_locate       [int unsigned];
  bit                            armed_locate      [int unsigned];

  logic        [PARK_QUEUES-1:0] queue_claimed;
  gob_state_e                    state_of             [NUM_BOOKS];
  logic        [     CAUSES-1:0] causes_of            [NUM_BOOKS];
  logic        [            7:0] clears_now           [NUM_BOOKS];
  logic        [            7:0] clears_prev          [NUM_BOOKS];

  // Name the side key of a book side
  function automatic int unsigned side_key(input logic [BOOK_W-1:0] book, input logic side);
    return 2 * int'(book) + int'(side);
  endfunction

  // Sort the slots of each stage
  always_comb begin
    for (int unsigned stage = 1; stage <= STAGES; stage++) begin
      applied[stage] = slot[stage].valid && slot[stage].tracked && !slot[stage].parked
                    && slot[stage].kind inside {SLOT_EVENT, SLOT_REPLACE_ADD};
      removal[stage] = applied[stage] && slot[stage].lvl_valid && !slot[stage].lvl_add;
    end
  end

  assign beat = gob_update_t'(m_axis_tdata);

  covergroup cp01_best_refill with function sample (logic side);
    side_cp: coverpoint side {bins bid = {SIDE_BID}; bins ask = {SIDE_ASK};}
  endgroup

  covergroup cp02_order_distance with function sample (int unsigned distance);
    distance_cp: coverpoint distance {bins slots[] = {[1 : 8]};}
  endgroup

  covergroup cp03_level_distance with function sample (int unsigned distance);
    distance_cp: coverpoint distance {bins slots[] = {[1 : 3]};}
  endgroup

  covergroup cp04_top_removals with function sample (int unsigned length);
    length_cp: coverpoint length {
      bins runs[] = {[1 : LONG_RUN - 1]}; bins long_run = {[LONG_RUN : $]};
    }
  endgroup

  covergroup cp05_replace_cross with function sample (logic side);
    side_cp: coverpoint side {bins bid = {SIDE_BID}; bins ask = {SIDE_ASK};}
  endgroup

  covergroup cp06_replace_round_trip with function sample (logic side);
    side_cp: coverpoint side {bins any_side = {SIDE_BID, SIDE_ASK};}
  endgroup

  covergroup cp11_zero_qty_level with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp12_both_sides with function sample (logic [1:0] side_mask);
    mask_cp: coverpoint side_mask {bins both = {2'b11};}
  endgroup

  covergroup cp13_levels_shown with function sample (logic side, logic [NLEV_W-1:0] nlevels);
    side_cp: coverpoint side {bins bid = {SIDE_BID}; bins ask = {SIDE_ASK};}
    nlevels_cp: coverpoint nlevels {bins shown[] = {[0 : TOPN_PUB]};}
    side_x_nlevels: cross side_cp, nlevels_cp;
  endgroup

  covergroup cp14_update_path with function sample (logic direct);
    path_cp: coverpoint direct {bins conflated = {1'b0}; bins direct_path = {1'b1};}
  endgroup

  covergroup cp16_output_held with function sample (logic hit);
    hit_cp: coverpoint hit {bins held = {1'b1};}
  endgroup

  covergroup cp17_gap_flags with function sample (int unsigned kind);
    kind_cp: coverpoint kind {bins other_book = {0}; bins second_gap = {1};}
  endgroup

  covergroup cp18_untracked with function sample (logic hit);
    hit_cp: coverpoint hit {bins invalid_entry = {1'b1};}
  endgroup

  covergroup cp19_dir_write_between with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp20_stale_command with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp21_reset_under_traffic with function sample (int unsigned kind);
    kind_cp: coverpoint kind {bins slots_in_flight = {0}; bins output_held = {1};}
  endgroup

  covergroup cp23_clear_waits with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp24_live_to_stale with function sample (int unsigned cause);
    cause_cp: coverpoint cause {
      bins price_range = {CAUSE_PRICE_RANGE};
      bins level_overflow = {CAUSE_LEVEL_OVERFLOW};
      bins far_full = {CAUSE_FAR_FULL};
      bins command = {CAUSE_COMMAND};
    }
  endgroup

  covergroup cp25_epoch_limit with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp29_far_full_building with function sample (logic hit);
    hit_cp: coverpoint hit {bins seen = {1'b1};}
  endgroup

  covergroup cp30_clear_waits_engines with function sample (int unsigned claimed);
    claimed_cp: coverpoint claimed {bins two_queues = {2};}
  endgroup

  cp01_best_refill         cp01 = new();
  cp02_order_distance      cp02 = new();
  cp03_level_distance      cp03 = new();
  cp04_top_removals        cp04 = new();
  cp05_replace_cross       cp05 = new();
  cp06_replace_round_trip  cp06 = new();
  cp11_zero_qty_level      cp11 = new();
  cp12_both_sides          cp12 = new();
  cp13_levels_shown        cp13 = new();
  cp14_update_path         cp14 = new();
  cp16_output_held         cp16 = new();
  cp17_gap_flags           cp17 = new();
  cp18_untracked           cp18 = new();
  cp19_dir_write_between   cp19 = new();
  cp20_stale_command       cp20 = new();
  cp21_reset_under_traffic cp21 = new();
  cp23_clear_waits         cp23 = new();
  cp24_live_to_stale       cp24 = new();
  cp25_epoch_limit         cp25 = new();
  cp29_far_full_building   cp29 = new();
  cp30_clear_waits_engines cp30 = new();

  // Track bases and published bests
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned key = 0; key < SIDE_KEYS; key++) begin
        best_known[key] <= 1'b0;
      end
    end else begin
      if (slot[5].valid && slot[5].tracked) begin
        base_of[slot[5].book] <= book_base;
      end
      if (view_valid) begin
        for (int unsigned side = 0; side < 2; side++) begin
          if (view_side_mask[side]) begin
            best_known[side_key(view_book, 1'(side))] <= view_side[side].nlevels != '0;
            best_offset[side_key(
                view_book, 1'(side)
            )] <= view_side[side].best_price - base_of[view_book];
          end
        end
      end
    end
  end

  // Catch an emptied best and the add that refills it on the next slot (CP1)
  always @(posedge clk) begin
    if (rst_n && top_removal && applied[11] && slot[11].lvl_valid && slot[11].lvl_add
        && slot[11].book == slot[12].book && slot[11].side == slot[12].side
        && slot[11].offset == slot[12].offset) begin
      cp01.sample(slot[12].side);
    end
  end

  // Match order IDs at every distance behind S4 (CP2)
  always @(posedge clk) begin
    if (rst_n && applied[4] && slot[4].kind == SLOT_EVENT
        && slot[4].evt.etype inside {EV_ADD, EV_CANCEL, EV_EXECUTE, EV_DELETE, EV_REPLACE}) begin
      for (int unsigned distance = 1; distance <= 8; distance++) begin
        if (applied[4+distance] && slot[4+distance].kind == SLOT_EVENT
            && slot[4+distance].book == slot[4].book
            && slot[4+distance].evt.order_id == slot[4].evt.order_id
            && slot[4+distance].evt.etype inside {EV_ADD, EV_CANCEL, EV_EXECUTE, EV_DELETE,
                                                  EV_REPLACE}) begin
          cp02.sample(distance);
        end
      end
    end
  end

  // Read the level forwarding select (CP3)
  always @(posedge clk) begin
    if (rst_n && slot[10].valid) begin
      for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
        if (lvl_fwd_sel[bit_index]) begin
          cp03.sample(bit_index + 1);
        end
      end
    end
  end

  // Count back-to-back removals of the best level of one side (CP4)
  always @(posedge clk) begin
    if (!rst_n) begin
      level_emptied_s12 <= 1'b0;
      run_length        <= 0;
    end else begin
      level_emptied_s12 <= level_valid && level_new.count == '0;
      if (top_removal && run_length != 0 && slot[12].book == run_book
          && slot[12].side == run_side) begin
        run_length <= run_length + 1;
      end else begin
        if (run_length != 0) begin
          cp04.sample(run_length);
        end
        run_length <= top_removal ? 1 : 0;
        run_book   <= slot[12].book;
        run_side   <= slot[12].side;
      end
    end
  end

  // The views written so far hold the best before the slot in s[12]
  assign top_removal = removal[12] && level_emptied_s12 && best_known[side_key(
      slot[12].book, slot[12].side
  )] && best_offset[side_key(
      slot[12].book, slot[12].side
  )] == PRICE_W'(slot[12].offset);

  // Compare both halves of a REPLACE with the best before it (CP5, CP6)
  always @(posedge clk) begin
    if (rst_n && applied[12] && slot[12].kind == SLOT_REPLACE_ADD && applied[13]
        && slot[13].kind == SLOT_EVENT && slot[13].evt.etype == EV_REPLACE
        && slot[13].lvl_valid && slot[12].lvl_valid) begin
      if (best_known[side_key(slot[13].book, slot[13].side)]) begin
        automatic logic [PRICE_W-1:0] best = best_offset[side_key(slot[13].book, slot[13].side)];
        automatic
        int signed
        old_sign = $signed(
            PRICE_W'(slot[13].offset) - best
        ) < 0 ? -1 : (PRICE_W'(slot[13].offset) == best ? 0 : 1);
        automatic
        int signed
        new_sign = $signed(
            PRICE_W'(slot[12].offset) - best
        ) < 0 ? -1 : (PRICE_W'(slot[12].offset) == best ? 0 : 1);
        if (old_sign != new_sign && new_sign != 0) begin
          cp05.sample(slot[13].side);
        end
        if (slot[12].offset == slot[13].offset && slot[12].lvl_qty == slot[13].lvl_qty
            && PRICE_W'(slot[13].offset) == best) begin
          cp06.sample(slot[13].side);
        end
      end
    end
  end

  // Watch levels, views and update paths (CP11 to CP14)
  always @(posedge clk) begin
    if (rst_n) begin
      if (level_valid && level_new.count != '0 && level_new.qty == '0) begin
        cp11.sample(1'b1);
      end
      if (view_valid) begin
        cp12.sample(view_side_mask);
        for (int unsigned side = 0; side < 2; side++) begin
          if (view_side_mask[side]) begin
            cp13.sample(1'(side), view_side[side].nlevels);
          end
        end
      end
      if (upd_sent) begin
        cp14.sample(upd_direct);
      end
    end
  end

  // Time the held output and follow the gaps (CP16, CP17)
  always @(posedge clk) begin
    if (!rst_n) begin
      held_cycles   <= 0;
      last_gap_book <= '0;
    end else begin
      if (m_axis_tvalid && !m_axis_tready) begin
        held_cycles <= held_cycles + 1;
        if (held_cycles + 1 == HOLD_CYCLES) begin
          cp16.sample(1'b1);
        end
      end else begin
        held_cycles <= 0;
      end
      if (slot[3].valid && book_gap) begin
        last_gap_book <= book_tracked ? slot[3].book : last_gap_book;
        if (m_axis_tvalid && !m_axis_tready && beat.gap) begin
          cp17.sample(1);
        end
      end
      if (m_axis_tvalid && m_axis_tready && beat.gap && BOOK_W'(beat.book) != last_gap_book) begin
        cp17.sample(0);
      end
    end
  end

  // Watch the directory and the untracked beats (CP18, CP19)
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_locate.delete();
      armed_locate.delete();
    end else begin
      if (slot[3].valid && slot[3].kind == SLOT_EVENT && !slot[3].replay) begin
        if (armed_locate.exists(slot[3].evt.locate)) begin
          armed_locate.delete(slot[3].evt.locate);
          cp19.sample(1'b1);
        end
        seen_locate[slot[3].evt.locate] = 1'b1;
        if (!book_tracked && 32'(slot[3].evt.locate) < DIR_LOCATES) begin
          cp18.sample(1'b1);
        end
      end
      if (dir_req && dir_we && dir_ack && seen_locate.exists(dir_locate)) begin
        armed_locate[dir_locate] = 1'b1;
      end
    end
  end

  // Catch the stale command and a reset under traffic (CP20, CP21)
  always @(posedge clk) begin
    rst_q         <= rst_n;
    in_flight_q   <= 1'b0;
    output_held_q <= m_axis_tvalid && !m_axis_tready;
    for (int unsigned stage = 1; stage <= STAGES; stage++) begin
      if (slot[stage].valid) begin
        in_flight_q <= 1'b1;
      end
    end
    if (rst_q && !rst_n) begin
      if (in_flight_q) begin
        cp21.sample(0);
      end
      if (output_held_q) begin
        cp21.sample(1);
      end
    end
    if (rst_n && ctl_req && ctl_mark_stale && ctl_ack) begin
      cp20.sample(1'b1);
    end
  end

  // Follow book states, stale causes and claimed queues (CP23 to CP25, CP29, CP30)
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_claimed <= '0;
      for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
        state_of[book]    <= ST_LIVE;
        causes_of[book]   <= '0;
        clears_now[book]  <= '0;
        clears_prev[book] <= '0;
      end
    end else begin
      for (int unsigned claimant = 0; claimant < 2; claimant++) begin
        if (claim_gnt[claimant]) begin
          queue_claimed[claim_queue[claimant]] <= 1'b1;
        end
      end
      for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
        if (claim_release[queue]) begin
          queue_claimed[queue] <= 1'b0;
        end
      end
      if (stall_clear_wait) begin
        cp23.sample(1'b1);
        cp30.sample($countones(queue_claimed));
      end

      if (sweep_pass) begin
        for (int unsigned book = 0; book < NUM_BOOKS; book++) begin
          clears_prev[book] <= clears_now[book];
          clears_now[book]  <= '0;
        end
      end
      if (slot[4].valid && slot[4].kind == SLOT_EVENT && slot[4].tracked && !slot[4].replay
          && slot[4].evt.etype == EV_CLEAR) begin
        if (32'(clears_now[slot[4].book]) + 32'(clears_prev[slot[4].book]) >= EPOCH_LIMIT) begin
          cp25.sample(1'b1);
        end
        if (!sweep_pass && clears_now[slot[4].book] != '1) begin
          clears_now[slot[4].book] <= clears_now[slot[4].book] + 1'b1;
        end
      end

      if (applied[6] && slot[6].exc == EXC_PRICE_RANGE && state_of[slot[6].book] == ST_BUILDING) begin
        causes_of[slot[6].book][CAUSE_PRICE_RANGE] <= 1'b1;
      end
      if (ctl_req && ctl_mark_stale && ctl_ack && state_of[ctl_book] == ST_BUILDING) begin
        causes_of[ctl_book][CAUSE_COMMAND] <= 1'b1;
      end
      if (slot[12].valid && slot[12].tracked && !slot[12].parked) begin
        state_of[slot[12].book] <= state_s12;
        if (slot[12].far_full && state_s12 == ST_BUILDING) begin
          cp29.sample(1'b1);
        end
        if (state_of[slot[12].book] == ST_BUILDING) begin
          if (slot[12].lvl_overflow) begin
            causes_of[slot[12].book][CAUSE_LEVEL_OVERFLOW] <= 1'b1;
          end
          if (slot[12].far_full) begin
            causes_of[slot[12].book][CAUSE_FAR_FULL] <= 1'b1;
          end
        end
        if (slot[12].evt.etype == EV_CLEAR && slot[12].kind == SLOT_EVENT) begin
          causes_of[slot[12].book] <= '0;
        end
        if (slot[12].evt.etype == EV_LIVE && slot[12].kind == SLOT_EVENT
            && state_of[slot[12].book] == ST_BUILDING && state_s12 == ST_STALE) begin
          for (int unsigned cause = 0; cause < CAUSES; cause++) begin
            if (causes_of[slot[12].book][cause]) begin
              cp24.sample(cause);
            end
          end
        end
      end
    end
  end

endmodule
