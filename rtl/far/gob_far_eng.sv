// Far store engine port

module gob_far_eng
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
          gob_fareng_if.far rc0,
          gob_fareng_if.far rc1,
          gob_fareng_if.far pull,

    // Engine copy reads
    output logic                     ram_re,
    output far_row_t                 ram_raddr[FAR_BANKS],
    input  logic     [FAR_ROW_W-1:0] ram_rdata[FAR_BANKS],

    // Writes of this cycle and since the read, waiting, or planned by the main slot
    input gob_far_write_t                  now_write      [FAR_BANKS],
    input gob_far_write_t                  hist1          [FAR_BANKS],
    input gob_far_write_t                  hist2          [FAR_BANKS],
    input gob_far_write_t                  pending        [FAR_BANKS][WBUF_DEPTH],
    input logic                            sweep_push,
    input logic           [FAR_BANK_W-1:0] sweep_push_bank,
    input far_row_t                        sweep_push_row,
    input logic           [  FAR_WAYS-1:0] sweep_push_mask,
    input logic                            plan_valid,
    input logic           [FAR_BANK_W-1:0] plan_bank,
    input logic           [  FAR_WAYS-1:0] plan_mask,
    input far_row_t                        s10_rows       [FAR_BANKS],
    input logic                            s9_rd,
    input far_row_t                        s9_rows        [FAR_BANKS],

    // Room for one more write operation in the buffers, and the ones in flight
    input  logic                 write_ok,
    input  logic [FAR_BANKS-1:0] bank_waiting,
    output logic [          1:0] write_inflight,

    // Chosen write, registered, for the bank buffers
    output gob_far_claim_t claim,

    // Count changes and nearest searches
    output logic                 change_valid,
    output logic [          1:0] change_port,
    output logic [   BOOK_W-1:0] change_book,
    output logic                 change_side,
    output logic [FAR_BKT_W-1:0] change_bucket,
    output logic                 change_up,
    input  logic [FAR_PORTS-1:0] near_ok,
    output logic [FAR_PORTS-1:0] near_wait,
    output logic [FAR_PORTS-1:0] port_idle,
    output logic                 near_valid,
    output logic [   BOOK_W-1:0] near_book,
    output logic                 near_side,
    output logic [FAR_BKT_W-1:0] near_bucket,
    output logic                 near_high,
    input  logic                 near_found,
    input  logic [FAR_BKT_W-1:0] near_result,
    input  logic [FAR_CNT_W-1:0] near_count,

    // Sweeper reads, lowest priority
    input  logic                            sweep_req,
    input  logic           [FAR_BANK_W-1:0] sweep_bank,
    input  far_row_t                        sweep_row,
    output logic                            sweep_gnt,
    output logic                            sweep_valid,
    output gob_far_entry_t                  sweep_entries[FAR_WAYS]
);

  // One operation between grant and response
  typedef struct packed {
    logic                valid;
    logic [1:0]          port;
    gob_far_op_e         op;
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [EPOCH_W-1:0]  epoch;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          level;
    logic                high;
  } eng_op_t;

  localparam int unsigned REPLAY_DEPTH = 3;
  localparam int unsigned REPLAY_W = 2;

  // Response of one operation
  typedef struct packed {
    logic       valid;
    logic [1:0] port;
    logic       nearest;
    logic       hit;
    gob_level_t level;
    logic       full;
  } eng_rsp_t;

  logic           [         FAR_PORTS-1:0] req;
  gob_far_op_e                             req_op            [   FAR_PORTS];
  logic           [         FAR_PORTS-1:0] ready;
  logic           [         FAR_PORTS-1:0] gnt;
  logic                                    rr_q;
  logic           [                   1:0] sel;

  eng_op_t                                 op_e0;
  eng_op_t                                 op_e1;
  eng_op_t                                 op_e2;
  logic                                    sweep_e1;
  logic                                    sweep_e2;
  logic           [        FAR_BANK_W-1:0] sweep_bank_e1;
  logic           [        FAR_BANK_W-1:0] sweep_bank_e2;
  far_row_t                                rows_e0           [   FAR_BANKS];
  far_row_t                                port_rows         [   FAR_PORTS] [FAR_BANKS];
  far_row_t                                replay_rows       [   FAR_BANKS];
  far_row_t                                rows_e1           [   FAR_BANKS];
  far_row_t                                rows_e2           [   FAR_BANKS];
  logic           [         FAR_PORTS-1:0] busy;
  logic           [         FAR_PORTS-1:0] write_busy;
  logic                                    e1_write;
  logic                                    e2_write;

  gob_far_entry_t                          view              [   FAR_SLOTS];
  logic           [         FAR_SLOTS-1:0] match;
  logic           [         FAR_SLOTS-1:0] free;
  logic                                    hit;
  logic           [        FAR_BANK_W-1:0] hit_bank;
  logic           [         FAR_WAY_W-1:0] hit_way;
  gob_level_t                              hit_level;
  far_slot_t                               choice;
  logic           [FAR_BANK_W+FAR_WAY_W:0] quiet_choice;
  logic           [FAR_BANK_W+FAR_WAY_W:0] any_choice;
  logic           [         FAR_SLOTS-1:0] quiet_free;
  logic           [         FAR_SLOTS-1:0] open;

  // Operations sent round again, oldest first
  eng_op_t                                 replay_q          [REPLAY_DEPTH];
  logic           [          REPLAY_W-1:0] replay_count;
  logic                                    replay_ready;
  logic                                    replay_take;
  logic                                    replaying_q;
  logic           [         FAR_PORTS-1:0] pick;
  logic           [         FAR_BANKS-1:0] claim_row_q;
  logic           [         FAR_SLOTS-1:0] waiting_q;
  logic           [         FAR_SLOTS-1:0] hist1_sel_q;
  logic           [         FAR_SLOTS-1:0] hist2_sel_q;
  logic           [         FAR_BANKS-1:0] plan_row_q;
  logic           [         FAR_BANKS-1:0] s10_row_q;
  logic                                    retry;
  logic                                    squash_e1;
  logic                                    squash_e0;
  eng_op_t                                 replay_next       [REPLAY_DEPTH];
  logic           [          REPLAY_W-1:0] replay_next_count;
  logic           [         FAR_PORTS-1:0] queued;
  logic           [         FAR_PORTS-1:0] head_near_ok;

  eng_rsp_t                                rsp_e3;
  gob_far_claim_t                          claim_d;
  logic                                    change_d;

  // Requests of the three ports
  assign req       = {pull.req, rc1.req, rc0.req};
  assign req_op[0] = rc0.op;
  assign req_op[1] = rc1.op;
  assign req_op[2] = pull.op;

  always_comb begin
    for (int unsigned port = 0; port < FAR_PORTS; port++) begin
      case (req_op[port])
        FAR_LOOKUP:  ready[port] = 1'b1;
        FAR_NEAREST: ready[port] = near_ok[port] && !write_busy[port];
        FAR_INSERT:  ready[port] = write_ok;
        FAR_DELETE:  ready[port] = write_ok;
        default:     ready[port] = 1'b0;
      endcase
      ready[port] = ready[port] && req[port] && init_done;
      near_wait[port] = (req[port] && req_op[port] == FAR_NEAREST)
                     || (replaying_q && replay_q[0].port == 2'(port)
                         && replay_q[0].op == FAR_NEAREST);
      head_near_ok[port] = replay_q[0].port == 2'(port) && near_ok[port] && !write_busy[port];
    end
  end

  // The oldest operation sent round again goes first, when it may
  always_comb begin
    case (replay_q[0].op)
      FAR_LOOKUP:  replay_ready = 1'b1;
      FAR_NEAREST: replay_ready = head_near_ok != '0;
      FAR_INSERT:  replay_ready = write_ok;
      FAR_DELETE:  replay_ready = write_ok;
      default:     replay_ready = 1'b0;
    endcase
  end

  assign replay_take = replaying_q && replay_ready;

  // Grant one operation a cycle: recentering engines in turn, then the pull, then the sweeper
  // Operations sent round again go before all of them. The choice among the ports is made
  // without them and overridden last, to keep the replay state off the long select path.
  always_comb begin
    pick = '0;
    if (ready[0] && (!ready[1] || !rr_q)) begin
      pick[0] = 1'b1;
    end else if (ready[1]) begin
      pick[1] = 1'b1;
    end else if (ready[2]) begin
      pick[2] = 1'b1;
    end
  end

  assign gnt       = replaying_q ? '0 : pick;
  assign sweep_gnt = init_done && pick == '0 && !replaying_q && sweep_req;
  assign rc0.gnt   = gnt[0];
  assign rc1.gnt   = gnt[1];
  assign pull.gnt  = gnt[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
    end else if (gnt[0]) begin
      rr_q <= 1'b1;
    end else if (gnt[1]) begin
      rr_q <= 1'b0;
    end
  end

  // Take the granted request
  always_comb begin
    sel = pick[1] ? 2'd1 : (pick[2] ? 2'd2 : 2'd0);
    op_e0 = '0;
    op_e0.valid = pick != '0;
    op_e0.port = sel;
    case (sel)
      2'd1: begin
        op_e0.op     = rc1.op;
        op_e0.book   = rc1.book;
        op_e0.side   = rc1.side;
        op_e0.epoch  = rc1.epoch;
        op_e0.offset = rc1.offset;
        op_e0.level  = rc1.level;
        op_e0.high   = rc1.toward_high;
      end
      2'd2: begin
        op_e0.op     = pull.op;
        op_e0.book   = pull.book;
        op_e0.side   = pull.side;
        op_e0.epoch  = pull.epoch;
        op_e0.offset = pull.offset;
        op_e0.level  = pull.level;
        op_e0.high   = pull.toward_high;
      end
      default: begin
        op_e0.op     = rc0.op;
        op_e0.book   = rc0.book;
        op_e0.side   = rc0.side;
        op_e0.epoch  = rc0.epoch;
        op_e0.offset = rc0.offset;
        op_e0.level  = rc0.level;
        op_e0.high   = rc0.toward_high;
      end
    endcase
    if (replaying_q) begin
      op_e0       = replay_q[0];
      op_e0.valid = replay_take;
    end
  end

  // Nearest search goes to the count pipeline in the grant cycle
  assign near_valid  = op_e0.valid && op_e0.op == FAR_NEAREST;
  assign near_book   = op_e0.book;
  assign near_side   = op_e0.side;
  assign near_bucket = far_bucket(op_e0.offset);
  assign near_high   = op_e0.high;

  // Hash every request ahead of the grant, then read the candidate rows of the one granted
  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      port_rows[0][bank] = far_hash(FAR_BANK_W'(bank), far_key(rc0.book, rc0.side, rc0.offset));
      port_rows[1][bank] = far_hash(FAR_BANK_W'(bank), far_key(rc1.book, rc1.side, rc1.offset));
      port_rows[2][bank] = far_hash(FAR_BANK_W'(bank), far_key(pull.book, pull.side, pull.offset));
      replay_rows[bank] = far_hash(FAR_BANK_W'(bank),
                                   far_key(replay_q[0].book, replay_q[0].side, replay_q[0].offset));
      if (replaying_q) begin
        rows_e0[bank] = replay_rows[bank];
      end else if (pick != '0) begin
        rows_e0[bank] = port_rows[sel][bank];
      end else begin
        rows_e0[bank] = sweep_row;
      end
    end
  end

  assign ram_re    = sweep_gnt || (op_e0.valid && op_e0.op != FAR_NEAREST);
  assign ram_raddr = rows_e0;

  // Carry the operation to its data
  always_ff @(posedge clk) begin
    op_e1 <= op_e0;
    op_e2 <= op_e1;
    if (squash_e0) op_e1.valid <= 1'b0;
    if (squash_e1) op_e2.valid <= 1'b0;
    sweep_e1      <= sweep_gnt;
    sweep_e2      <= sweep_e1;
    sweep_bank_e1 <= sweep_bank;
    sweep_bank_e2 <= sweep_bank_e1;
    rows_e1       <= rows_e0;
    rows_e2       <= rows_e1;
    if (!rst_n) begin
      op_e1.valid <= 1'b0;
      op_e2.valid <= 1'b0;
      sweep_e1    <= 1'b0;
      sweep_e2    <= 1'b0;
    end
  end

  // Compare in E1 the rows that the claim checks of E2 will need
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      claim_row_q[bank] <= rows_e1[bank] == rows_e2[bank];
      plan_row_q[bank]  <= rows_e1[bank] == s10_rows[bank];
      s10_row_q[bank]   <= s9_rd && rows_e1[bank] == s9_rows[bank];
    end
  end

  // Find in E1 the ways that the two writes before E2 cover, which are the write of E1 and
  // the one before it
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        hist1_sel_q[bank*FAR_WAYS+way] <= now_write[bank].valid
                                       && now_write[bank].row == rows_e1[bank]
                                       && now_write[bank].mask[way];
        hist2_sel_q[bank*FAR_WAYS+way] <= hist1[bank].valid && hist1[bank].row == rows_e1[bank]
                                       && hist1[bank].mask[way];
      end
    end
  end

  // Find in E1 the ways that waiting writes hold in E2, those pushed in E1 included
  // A write that leaves its buffer in E1 still counts as taken for one cycle, which only makes
  // the choice a little more careful.
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        logic held;
        held = (claim.valid && claim.bank == FAR_BANK_W'(bank) && claim.row == rows_e1[bank]
                && claim.mask[way])
            || (sweep_push && sweep_push_bank == FAR_BANK_W'(bank)
                && sweep_push_row == rows_e1[bank] && sweep_push_mask[way]);
        for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
          if (pending[bank][index].valid && pending[bank][index].row == rows_e1[bank]
              && pending[bank][index].mask[way]) begin
            held = 1'b1;
          end
        end
        waiting_q[bank*FAR_WAYS+way] <= held;
      end
    end
  end

  // Bring the candidate entries up to date in E2
  // A main slot in S10 may claim any free way of its rows in this very cycle, so those ways
  // count as taken here to avoid a combinational path between the two choices.
  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        gob_far_entry_t stored;
        gob_far_entry_t entry;
        logic           taken;

        // Every way a waiting or chosen write covers is taken whatever it holds, so the free
        // test reads the entry before those writes are laid over it.
        stored = far_way(ram_rdata[bank], way);
        if (hist2_sel_q[bank*FAR_WAYS+way]) begin
          stored = hist2[bank].entry;
        end
        if (hist1_sel_q[bank*FAR_WAYS+way]) begin
          stored = hist1[bank].entry;
        end
        entry = stored;
        taken = 1'b0;
        taken = waiting_q[bank*FAR_WAYS+way];
        for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
          if (pending[bank][index].valid && pending[bank][index].row == rows_e2[bank]
              && pending[bank][index].mask[way]) begin
            entry = pending[bank][index].entry;
          end
        end
        if (claim.valid && claim.bank == FAR_BANK_W'(bank) && claim_row_q[bank]
            && claim.mask[way]) begin
          entry = claim.entry;
          taken = 1'b1;
        end
        if (plan_valid && plan_bank == FAR_BANK_W'(bank) && plan_row_q[bank] && plan_mask[way])
        begin
          taken = 1'b1;
        end
        open[bank*FAR_WAYS+way] = !taken && far_free(stored, op_e2.book, op_e2.epoch);
        if (s10_row_q[bank]) begin
          taken = 1'b1;
        end

        view[bank*FAR_WAYS+way] = entry;
        match[bank*FAR_WAYS+way] =
            far_match(entry, op_e2.book, op_e2.side, op_e2.offset, op_e2.epoch);
        free[bank*FAR_WAYS+way] = !taken && far_free(stored, op_e2.book, op_e2.epoch);
      end
    end
  end

  assign {hit, hit_bank, hit_way} = far_find(match);
  assign hit_level = hit ? view[32'(hit_bank)*FAR_WAYS+32'(hit_way)].level : '0;

  // Prefer a bank with no write waiting that the main slot is not writing now
  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      for (int unsigned way = 0; way < FAR_WAYS; way++) begin
        quiet_free[bank*FAR_WAYS+way] = free[bank*FAR_WAYS+way] && !bank_waiting[bank]
                                     && !(plan_valid && plan_bank == FAR_BANK_W'(bank));
      end
    end
  end

  assign quiet_choice = far_choose(quiet_free);
  assign any_choice = far_choose(free);
  assign choice = quiet_choice[FAR_BANK_W+FAR_WAY_W] ? quiet_choice[FAR_BANK_W+FAR_WAY_W-1:0]
                                                     : any_choice[FAR_BANK_W+FAR_WAY_W-1:0];

  // Choose again later when the only free slots lie in rows of the main slot in S10
  assign retry = op_e2.valid && op_e2.op == FAR_INSERT && !hit && free == '0 && open != '0;
  assign squash_e1 = retry && op_e1.valid && op_e1.port == op_e2.port;
  assign squash_e0 = retry && op_e0.valid && op_e0.port == op_e2.port;

  // Queue the retried operation with the younger ones of its port, in order
  always_comb begin
    logic [REPLAY_W-1:0] count;
    for (int unsigned index = 0; index < REPLAY_DEPTH; index++) begin
      replay_next[index] = replay_q[index];
    end
    count = replay_count;
    if (replay_take) begin
      for (int unsigned index = 0; index + 1 < REPLAY_DEPTH; index++) begin
        replay_next[index] = replay_q[index+1];
      end
      count = count - 1'b1;
    end
    if (retry) begin
      replay_next[count] = op_e2;
      count = count + 1'b1;
      if (squash_e1) begin
        replay_next[count] = op_e1;
        count = count + 1'b1;
      end
      if (squash_e0) begin
        replay_next[count] = op_e0;
        count = count + 1'b1;
      end
    end
    replay_next_count = count;
  end

  always_ff @(posedge clk) begin
    replay_q     <= replay_next;
    replay_count <= replay_next_count;
    replaying_q  <= replay_next_count != '0;
    if (!rst_n) begin
      replay_count <= '0;
      replaying_q  <= 1'b0;
    end
  end

  // Decide the write of an insert or delete
  always_comb begin
    claim_d = '0;
    claim_d.bank = hit ? hit_bank : choice[FAR_WAY_W+:FAR_BANK_W];
    claim_d.row = rows_e2[claim_d.bank];
    claim_d.mask = '0;
    claim_d.mask[hit?hit_way : choice[FAR_WAY_W-1:0]] = 1'b1;
    change_d = 1'b0;
    if (op_e2.valid && op_e2.op == FAR_INSERT && !retry) begin
      claim_d.valid        = hit || any_choice[FAR_BANK_W+FAR_WAY_W];
      claim_d.entry.valid  = 1'b1;
      claim_d.entry.epoch  = op_e2.epoch;
      claim_d.entry.book   = op_e2.book;
      claim_d.entry.side   = op_e2.side;
      claim_d.entry.offset = op_e2.offset;
      claim_d.entry.level  = op_e2.level;
      change_d             = !hit && free != '0;
    end else if (op_e2.valid && op_e2.op == FAR_DELETE) begin
      claim_d.valid = hit;
      change_d      = hit;
    end
  end

  // Register the write, the count change and the response
  always_ff @(posedge clk) begin
    claim          <= claim_d;
    change_valid   <= change_d;
    change_port    <= op_e2.port;
    change_book    <= op_e2.book;
    change_side    <= op_e2.side;
    change_bucket  <= far_bucket(op_e2.offset);
    change_up      <= op_e2.op == FAR_INSERT;
    rsp_e3.valid   <= op_e2.valid && !retry;
    rsp_e3.port    <= op_e2.port;
    rsp_e3.nearest <= op_e2.op == FAR_NEAREST;
    rsp_e3.hit     <= hit;
    rsp_e3.level   <= hit_level;
    rsp_e3.full    <= op_e2.op == FAR_INSERT && !hit && free == '0;
    if (!rst_n) begin
      claim.valid  <= 1'b0;
      change_valid <= 1'b0;
      rsp_e3.valid <= 1'b0;
    end
  end

  // Entries of the sweeper's row
  assign sweep_valid = sweep_e2;
  always_comb begin
    for (int unsigned way = 0; way < FAR_WAYS; way++) begin
      sweep_entries[way] = view[32'(sweep_bank_e2)*FAR_WAYS+way];
    end
  end
  assign e2_write = op_e2.valid && (op_e2.op == FAR_INSERT || op_e2.op == FAR_DELETE);

  assign e1_write = op_e1.valid && (op_e1.op == FAR_INSERT || op_e1.op == FAR_DELETE);
  assign write_inflight = 2'(e1_write) + 2'(e2_write) + 2'(claim.valid);

  // Ports with nothing asked and nothing in flight
  always_comb begin
    queued = '0;
    for (int unsigned index = 0; index < REPLAY_DEPTH; index++) begin
      for (int unsigned port = 0; port < FAR_PORTS; port++) begin
        if (REPLAY_W'(index) < replay_count && replay_q[index].port == 2'(port)) begin
          queued[port] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < FAR_PORTS; port++) begin
      busy[port] = queued[port] || (op_e1.valid && op_e1.port == 2'(port))
                || (op_e2.valid && op_e2.port == 2'(port))
                || (rsp_e3.valid && rsp_e3.port == 2'(port));
      port_idle[port] = !req[port] && !busy[port] && !gnt[port];
      write_busy[port] = (e1_write && op_e1.port == 2'(port))
                      || (e2_write && op_e2.port == 2'(port))
                      || (change_valid && change_port == 2'(port));
    end
  end

  // Responses in grant order, three cycles after the grant unless an insert went round again
  assign rc0.rsp_valid  = rsp_e3.valid && rsp_e3.port == 2'd0;
  assign rc1.rsp_valid  = rsp_e3.valid && rsp_e3.port == 2'd1;
  assign pull.rsp_valid = rsp_e3.valid && rsp_e3.port == 2'd2;

  assign rc0.rsp_hit    = rsp_e3.hit;
  assign rc1.rsp_hit    = rsp_e3.hit;
  assign pull.rsp_hit   = rsp_e3.hit;
  assign rc0.rsp_level  = rsp_e3.level;
  assign rc1.rsp_level  = rsp_e3.level;
  assign pull.rsp_level = rsp_e3.level;
  assign rc0.rsp_full   = rsp_e3.full;
  assign rc1.rsp_full   = rsp_e3.full;
  assign pull.rsp_full  = rsp_e3.full;

  assign rc0.rsp_found  = rsp_e3.nearest && near_found;
  assign rc1.rsp_found  = rsp_e3.nearest && near_found;
  assign pull.rsp_found = rsp_e3.nearest && near_found;
  assign rc0.rsp_bucket = near_result;
  assign rc1.rsp_bucket = near_result;
  assign pull.rsp_bucket = near_result;
  assign rc0.rsp_count  = near_count;
  assign rc1.rsp_count  = near_count;
  assign pull.rsp_count = near_count;

endmodule
