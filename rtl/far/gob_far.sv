// Far store

module gob_far
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           gob_pipe_if.unit  pipe,
           gob_far_if.far    far,
           gob_fareng_if.far rc0,
           gob_fareng_if.far rc1,
           gob_fareng_if.far pull,
           gob_bookst_if.far bookst,
    output logic             init_done
);

  localparam int unsigned WALK_ROWS = (FAR_ROWS > NUM_BOOKS) ? FAR_ROWS : NUM_BOOKS;
  localparam int unsigned WALK_W = $clog2(WALK_ROWS);

  logic           [    WALK_W-1:0] walk_row;
  logic                            walk;

  // Main and engine copies, written alike
  logic                            main_re;
  far_row_t                        main_raddr     [FAR_BANKS];
  logic           [ FAR_ROW_W-1:0] main_rdata     [FAR_BANKS];
  logic                            eng_re;
  far_row_t                        eng_raddr      [FAR_BANKS];
  logic           [ FAR_ROW_W-1:0] eng_rdata      [FAR_BANKS];
  gob_far_write_t                  bank_write     [FAR_BANKS];
  gob_far_write_t                  hist1          [FAR_BANKS];
  gob_far_write_t                  hist2          [FAR_BANKS];

  // Bank buffers
  logic           [ FAR_BANKS-1:0] buf_push;
  gob_far_write_t                  buf_in;
  logic           [ FAR_BANKS-1:0] buf_pop;
  logic           [ FAR_BANKS-1:0] main_bank;
  gob_far_write_t                  buf_head       [FAR_BANKS];
  gob_far_write_t                  pending        [FAR_BANKS] [WBUF_DEPTH];
  logic           [WBUF_CNT_W-1:0] occupancy      [FAR_BANKS];
  logic           [           1:0] write_inflight;
  logic                            write_ok;
  logic           [ FAR_BANKS-1:0] bank_waiting;
  logic                            buffers_ok;
  logic                            flush_room;

  // Main path
  logic                            s10_rd;
  far_row_t                        s10_rows       [FAR_BANKS];
  logic                            s9_rd;
  far_row_t                        s9_rows        [FAR_BANKS];
  gob_far_loc_t                    plan;
  gob_far_claim_t                  main_write;
  logic                            count_valid;
  logic                            count_up;
  logic                            zero_valid;

  // Engine port
  gob_far_claim_t                  claim;
  logic                            change_valid;
  logic           [           1:0] change_port;
  logic           [    BOOK_W-1:0] change_book;
  logic                            change_side;
  logic           [ FAR_BKT_W-1:0] change_bucket;
  logic                            change_up;
  logic           [ FAR_PORTS-1:0] near_ok;
  logic           [ FAR_PORTS-1:0] near_wait;
  logic           [ FAR_PORTS-1:0] port_idle;
  logic                            near_valid;
  logic           [    BOOK_W-1:0] near_book;
  logic                            near_side;
  logic           [ FAR_BKT_W-1:0] near_bucket;
  logic                            near_high;
  logic                            near_found;
  logic           [ FAR_BKT_W-1:0] near_result;
  logic           [ FAR_CNT_W-1:0] near_count;

  // Sweeper
  logic                            sweep_req;
  logic           [FAR_BANK_W-1:0] sweep_bank;
  far_row_t                        sweep_row;
  logic                            sweep_gnt;
  logic                            sweep_valid;
  gob_far_entry_t                  sweep_entries  [ FAR_WAYS];
  logic                            sweep_push_ok;
  logic                            sweep_push;
  gob_far_write_t                  sweep_write;

  // Walk every far row and count row to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_row  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      walk_row <= walk_row + 1'b1;
      if (walk_row == WALK_W'(WALK_ROWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign walk = !init_done;

  // Main path
  gob_far_main u_main (
      .clk        (clk),
      .rst_n      (rst_n),
      .pipe       (pipe),
      .far        (far),
      .ram_re     (main_re),
      .ram_raddr  (main_raddr),
      .ram_rdata  (main_rdata),
      .now_write  (bank_write),
      .hist1      (hist1),
      .hist2      (hist2),
      .pending    (pending),
      .eng_claim  (claim),
      .s10_rd     (s10_rd),
      .s10_rows   (s10_rows),
      .s9_rd      (s9_rd),
      .s9_rows    (s9_rows),
      .plan_loc   (plan),
      .write      (main_write),
      .count_valid(count_valid),
      .count_up   (count_up)
  );

  // Engine operations on the engine copy
  gob_far_eng u_eng (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .rc0            (rc0),
      .rc1            (rc1),
      .pull           (pull),
      .ram_re         (eng_re),
      .ram_raddr      (eng_raddr),
      .ram_rdata      (eng_rdata),
      .now_write      (bank_write),
      .hist1          (hist1),
      .hist2          (hist2),
      .pending        (pending),
      .sweep_push     (sweep_push),
      .sweep_push_bank(sweep_bank),
      .sweep_push_row (sweep_write.row),
      .sweep_push_mask(sweep_write.mask),
      .plan_valid     (plan.valid),
      .plan_bank      (plan.bank),
      .plan_mask      (plan.mask),
      .s10_rows       (s10_rows),
      .s9_rd          (s9_rd),
      .s9_rows        (s9_rows),
      .write_ok       (write_ok),
      .bank_waiting   (bank_waiting),
      .write_inflight (write_inflight),
      .claim          (claim),
      .change_valid   (change_valid),
      .change_port    (change_port),
      .change_book    (change_book),
      .change_side    (change_side),
      .change_bucket  (change_bucket),
      .change_up      (change_up),
      .near_ok        (near_ok),
      .near_wait      (near_wait),
      .port_idle      (port_idle),
      .near_valid     (near_valid),
      .near_book      (near_book),
      .near_side      (near_side),
      .near_bucket    (near_bucket),
      .near_high      (near_high),
      .near_found     (near_found),
      .near_result    (near_result),
      .near_count     (near_count),
      .sweep_req      (sweep_req),
      .sweep_bank     (sweep_bank),
      .sweep_row      (sweep_row),
      .sweep_gnt      (sweep_gnt),
      .sweep_valid    (sweep_valid),
      .sweep_entries  (sweep_entries)
  );

  // Room for every write in flight, one more operation and one sweep
  // The credit is registered to keep it off the grant path, so it also counts the operation
  // granted and the write pushed in the cycle it is computed.
  always_comb begin
    buffers_ok = 1'b1;
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      if (32'(occupancy[bank]) + 32'(write_inflight) + 4 > WBUF_DEPTH) begin
        buffers_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ok <= 1'b0;
    end else begin
      write_ok <= buffers_ok && flush_room;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      bank_waiting[bank] = occupancy[bank] != '0;
    end
  end
  assign sweep_push_ok = !claim.valid
                      && 32'(occupancy[sweep_bank]) + 32'(write_inflight) + 1 <= WBUF_DEPTH;

  // Stale-epoch sweeper
  gob_far_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .req        (sweep_req),
      .bank       (sweep_bank),
      .row        (sweep_row),
      .gnt        (sweep_gnt),
      .data_valid (sweep_valid),
      .entries    (sweep_entries),
      .pending    (pending),
      .plan_valid (plan.valid),
      .plan_bank  (plan.bank),
      .plan_row   (plan.row),
      .claim_valid(claim.valid),
      .claim_bank (claim.bank),
      .claim_row  (claim.row),
      .s10_rd     (s10_rd),
      .s10_rows   (s10_rows),
      .push_ok    (sweep_push_ok),
      .push       (sweep_push),
      .push_write (sweep_write),
      .epoch_book (bookst.far_sweep_book),
      .epoch      (bookst.far_sweep_epoch),
      .pass       (bookst.far_sweep_pass)
  );

  // Buffer the engine and sweeper writes by bank
  always_comb begin
    buf_push = '0;
    buf_in   = '0;
    if (claim.valid) begin
      buf_push[claim.bank] = 1'b1;
      buf_in.valid         = 1'b1;
      buf_in.row           = claim.row;
      buf_in.mask          = claim.mask;
      buf_in.entry         = claim.entry;
    end else if (sweep_push) begin
      buf_push[sweep_bank] = 1'b1;
      buf_in               = sweep_write;
    end
  end

  for (genvar bank = 0; bank < FAR_BANKS; bank++) begin : g_buffer
    gob_far_wbuf u_wbuf (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (buf_push[bank]),
        .push_write(buf_in),
        .pop       (buf_pop[bank]),
        .head      (buf_head[bank]),
        .entries   (pending[bank]),
        .occupancy (occupancy[bank])
    );
  end

  // Give each bank to the walk, the main plan, or the oldest buffered write
  // A buffer yields to the main slot's plan and not to its write, because the write enable
  // comes late in S11 from the side stage and a pop fans out over the whole buffer. A plan that
  // ends without a write leaves its bank idle for that cycle.
  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      main_bank[bank] = plan.valid && plan.bank == FAR_BANK_W'(bank);
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
      buf_pop[bank]    = 1'b0;
      bank_write[bank] = '0;
      if (walk) begin
        bank_write[bank].valid = 32'(walk_row) < FAR_ROWS;
        bank_write[bank].row   = far_row_t'(walk_row);
        bank_write[bank].mask  = '1;
      end else if (main_bank[bank]) begin
        bank_write[bank].valid = main_write.valid;
        bank_write[bank].row   = main_write.row;
        bank_write[bank].mask  = main_write.mask;
        bank_write[bank].entry = main_write.entry;
      end else if (buf_head[bank].valid) begin
        bank_write[bank] = buf_head[bank];
        buf_pop[bank]    = 1'b1;
      end
    end
  end

  // Keep the writes of the last two cycles for reads still in flight
  always_ff @(posedge clk) begin
    hist1 <= bank_write;
    hist2 <= hist1;
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < FAR_BANKS; bank++) begin
        hist1[bank].valid <= 1'b0;
        hist2[bank].valid <= 1'b0;
      end
    end
  end

  // Four banks in each copy, their second read ports left open
  for (genvar bank = 0; bank < FAR_BANKS; bank++) begin : g_bank
    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(FAR_ROWS),
        .WIDTH(FAR_ROW_W),
        .LANES(FAR_WAYS)
    ) u_main_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (main_re),
        .raddr (main_raddr[bank]),
        .rdata (main_rdata[bank]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (),
        .rdata2(),
        .we    (bank_write[bank].valid),
        .waddr (bank_write[bank].row),
        .wdata ({FAR_WAYS{bank_write[bank].entry}}),
        .wmask (bank_write[bank].mask)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    /* verilator lint_off PINCONNECTEMPTY */
    gob_ram_1r1w #(
        .DEPTH(FAR_ROWS),
        .WIDTH(FAR_ROW_W),
        .LANES(FAR_WAYS)
    ) u_eng_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .re    (eng_re),
        .raddr (eng_raddr[bank]),
        .rdata (eng_rdata[bank]),
        .re2   (1'b0),
        .raddr2('0),
        .gnt2  (),
        .rdata2(),
        .we    (bank_write[bank].valid),
        .waddr (bank_write[bank].row),
        .wdata ({FAR_WAYS{bank_write[bank].entry}}),
        .wmask (bank_write[bank].mask)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Bucket counts, changed from S12
  assign zero_valid = pipe.s[12].valid && pipe.s[12].kind == SLOT_ENGINE
                   && pipe.s[12].eng.side_zero;

  gob_far_count u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk         (walk),
      .walk_row     (walk_row[BOOK_W-1:0]),
      .main_valid   (count_valid),
      .main_up      (count_up),
      .main_book    (pipe.s[12].book),
      .main_side    (pipe.s[12].side),
      .main_bucket  (far_bucket(pipe.s[12].offset)),
      .zero_valid   (zero_valid),
      .zero_book    (pipe.s[12].eng.book),
      .change_valid (change_valid),
      .change_port  (change_port),
      .change_book  (change_book),
      .change_side  (change_side),
      .change_bucket(change_bucket),
      .change_up    (change_up),
      .near_wait    (near_wait),
      .port_idle    (port_idle),
      .flush_room   (flush_room),
      .near_ok      (near_ok),
      .near_valid   (near_valid),
      .near_book    (near_book),
      .near_side    (near_side),
      .near_bucket  (near_bucket),
      .near_high    (near_high),
      .near_found   (near_found),
      .near_result  (near_result),
      .near_count   (near_count)
  );

endmodule
