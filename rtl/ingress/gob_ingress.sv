// Event ingress, locate directory and book bases

module gob_ingress
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [255:0] s_axis_tdata,

    input  logic               init_done_all,
           gob_evt_if.ingress  evt,
           gob_pipe_if.unit    pipe,
           gob_book_if.ingress book,
           gob_cfg_if.ingress  cfg,
    output logic               init_done
);

  localparam int unsigned DIR_LANE_W = $clog2(DIR_PER_ROW);
  localparam int unsigned DIR_INDEX_W = $clog2(DIR_LOCATES);
  localparam int unsigned DIR_SUBBANKS = (DIR_ROWS >= 8) ? 8 : 1;
  localparam int unsigned BASE_SUBBANKS = (NUM_BOOKS >= 8) ? 8 : 1;
  localparam int unsigned WALK_ROWS = (DIR_ROWS > NUM_BOOKS) ? DIR_ROWS : NUM_BOOKS;
  localparam int unsigned WALK_W = $clog2(WALK_ROWS);
  localparam int unsigned DIFF_W = PRICE_W + 1;
  localparam int unsigned PRICE_TICKS = FAR_LEVELS ? RANGE_TICKS : WIN_TICKS;
  localparam int unsigned TICKS_W = $clog2(PRICE_TICKS);
  localparam int unsigned HIGH_W = DIFF_W - TICKS_W;

  // Ask for a free slot after 16 refusals of a register read
  // The base RAM is read at S3, two cycles after the directory at S1, so a free slot reaches
  // it two cycles later. The base read asks three refusals earlier, because the second slot of a
  // REPLACE, new or replayed, reads a base and can put its slot off by one more cycle.
  localparam int unsigned DIR_STEAL_AFTER = 16;
  localparam int unsigned BASE_STEAL_AFTER = DIR_STEAL_AFTER - 3;

  typedef gob_dir_entry_t [DIR_PER_ROW-1:0] gob_dir_row_t;

  // Beat and issue
  logic                             tready_q;
  logic                             beat_fire;
  gob_event_t                       beat;
  logic                             evt_valid_q;
  gob_event_t                       evt_q;

  // Sequence check
  logic                             seq_seen_q;
  logic           [      SEQ_W-1:0] seq_expect_q;
  logic                             gap_s1;
  logic                             gap_s2_q;
  logic                             gap_s3_q;

  // Directory
  logic                             dir_re;
  logic           [ DIR_ROW_AW-1:0] dir_raddr;
  logic           [  DIR_ROW_W-1:0] dir_rdata;
  logic                             dir_re2;
  logic                             dir_gnt2;
  logic           [  DIR_ROW_W-1:0] dir_rdata2;
  logic                             dir_we;
  logic           [ DIR_ROW_AW-1:0] dir_waddr;
  logic           [  DIR_ROW_W-1:0] dir_wdata;
  logic           [DIR_PER_ROW-1:0] dir_wmask;
  logic                             dir_in_range_s1;
  logic                             dir_rd_s2_q;
  logic                             dir_rd_s3_q;
  logic           [ DIR_LANE_W-1:0] dir_lane_s2_q;
  logic           [ DIR_LANE_W-1:0] dir_lane_s3_q;
  gob_dir_row_t                     dir_row_s3;
  gob_dir_row_t                     dir_row_cfg;
  gob_dir_entry_t                   dir_entry_s3;
  logic                             dir_write_go;
  logic                             dir_write_wait;
  logic                             dir_steal;
  logic                             dir_steal_taken;
  logic           [ DIR_LANE_W-1:0] cfg_dir_lane;

  // Book resolve at S3
  logic                             event_s3;
  logic                             replay_s3;
  logic                             replace_add_s3;

  // Book bases
  logic                             base_re;
  logic           [     BOOK_W-1:0] base_raddr;
  logic           [    PRICE_W-1:0] base_rdata;
  logic                             base_re2;
  logic                             base_gnt2;
  logic           [    PRICE_W-1:0] base_rdata2;
  logic                             base_we;
  logic           [     BOOK_W-1:0] base_waddr;
  logic           [    PRICE_W-1:0] base_wdata;
  logic                             base_rd_s4_q;
  logic                             base_rd_s5_q;
  logic                             base_write_go;
  logic                             base_steal;
  logic           [    PRICE_W-1:0] price_s5;
  logic           [     DIFF_W-1:0] price_ext_s5;
  logic           [     DIFF_W-1:0] base_ext_s5;
  logic           [   OFFSET_W-1:0] offset_s5;
  logic           [     HIGH_W-1:0] price_high_s5;
  logic           [     HIGH_W-1:0] base_high_next;
  logic                             low_borrow_s5;
  logic                             in_range_s5;

  // Initialization walk
  logic                             walking_q;
  logic           [     WALK_W-1:0] walk_row_q;
  logic                             init_done_q;

  // Ask the issue plan for a slot with no RAM read
  // The plan then holds back the beat, replay or waiting CLEAR of that slot. The second slot of
  // a REPLACE cannot move. It reads a base, so the base read waits for the next plan, but it
  // reads no directory row and frees the main port as a held-back beat does.
  assign evt.steal       = dir_steal || base_steal;
  assign dir_steal_taken = evt.steal_placed || evt.add_planned;

  // Offer a beat only when the issue plan has a free slot for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= init_done_all && evt.accept_next;
    end
  end

  // Gate tready with reset, because tready_q keeps its value until the first
  // edge in reset
  assign s_axis_tready = tready_q && rst_n;
  assign beat_fire     = s_axis_tvalid && s_axis_tready;

  // Decode and clear the ignored fields
  always_comb begin
    beat          = gob_event_t'(s_axis_tdata);
    beat.flags    = '0;
    beat.reserved = '0;
  end

  assign evt.beat_accept    = beat_fire;
  assign evt.replace_accept = beat_fire && (beat.etype == EV_REPLACE);
  assign evt.clear_accept   = beat_fire && (beat.etype == EV_CLEAR);

  // A refused beat must be offered again unchanged, so the issue plan knows the next one
  assign evt.held_not_clear = s_axis_tvalid && !s_axis_tready && (beat.etype != EV_CLEAR);

  // Register the beat for issue in S1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      evt_q <= beat;
    end
  end

  assign evt.valid = evt_valid_q;
  assign evt.evt = evt_q;

  // Check the upstream sequence in S1
  assign gap_s1 = evt_valid_q && seq_seen_q && (evt_q.seq != seq_expect_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_seen_q <= 1'b0;
    end else if (evt_valid_q) begin
      seq_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_valid_q) begin
      seq_expect_q <= evt_q.seq + 1'b1;
    end
  end

  // Read the directory row in S1 for a new event
  // A replayed event takes the book of its park queue, which the slot carries from issue. The
  // directory may map its locate to another book by now.
  assign dir_in_range_s1 = (32'(pipe.s[1].evt.locate) < DIR_LOCATES);
  assign dir_re = pipe.s[1].valid && (pipe.s[1].kind == SLOT_EVENT) && !pipe.s[1].replay
               && dir_in_range_s1;
  assign dir_raddr = pipe.s[1].evt.locate[DIR_INDEX_W-1:DIR_LANE_W];

  // Carry the directory read and the gap to S3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_rd_s2_q   <= 1'b0;
      dir_rd_s3_q   <= 1'b0;
      dir_lane_s2_q <= '0;
      dir_lane_s3_q <= '0;
      gap_s2_q      <= 1'b0;
      gap_s3_q      <= 1'b0;
    end else begin
      dir_rd_s2_q   <= dir_re;
      dir_rd_s3_q   <= dir_rd_s2_q;
      dir_lane_s2_q <= pipe.s[1].evt.locate[DIR_LANE_W-1:0];
      dir_lane_s3_q <= dir_lane_s2_q;
      gap_s2_q      <= gap_s1;
      gap_s3_q      <= gap_s2_q;
    end
  end

  // Resolve the book in S3
  assign dir_row_s3     = gob_dir_row_t'(dir_rdata);
  assign dir_entry_s3   = dir_row_s3[dir_lane_s3_q];
  assign event_s3       = pipe.s[3].valid && (pipe.s[3].kind == SLOT_EVENT);
  assign replay_s3      = event_s3 && pipe.s[3].replay;
  assign replace_add_s3 = pipe.s[3].valid && (pipe.s[3].kind == SLOT_REPLACE_ADD);

  always_comb begin
    book.tracked = 1'b0;
    book.book    = '0;
    if (replay_s3) begin
      book.tracked = pipe.s[3].tracked;
      book.book    = pipe.s[3].book;
    end else if (event_s3) begin
      book.tracked = dir_rd_s3_q && dir_entry_s3.valid;
      book.book    = book.tracked ? dir_entry_s3.book[BOOK_W-1:0] : '0;
    end else if (replace_add_s3) begin
      book.tracked = pipe.s[4].tracked;
      book.book    = pipe.s[4].book;
    end
  end

  // Report the gap three cycles after its handshake, whatever slot S3 holds
  // A CLEAR that waits for a park queue is issued later than its handshake, and a gap gated
  // with the new event in S3 was lost behind it. The gap flags every book side and is counted
  // once, so it needs no slot.
  assign book.gap = gap_s3_q;

  // Offer the book of every lane with the pick
  always_comb begin
    for (int unsigned lane = 0; lane < DIR_PER_ROW; lane++) begin
      book.lane_book[lane] = dir_row_s3[lane].book[BOOK_W-1:0];
      book.lane_pick[lane] = event_s3 && dir_rd_s3_q && dir_row_s3[lane].valid
                          && (dir_lane_s3_q == DIR_LANE_W'(lane));
    end
    book.other_book = '0;
    if (replay_s3) begin
      book.other_book = pipe.s[3].book;
    end else if (replace_add_s3) begin
      book.other_book = pipe.s[4].book;
    end
  end

  // Read the book base in S3
  assign base_re    = book.tracked;
  assign base_raddr = book.book;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_rd_s4_q <= 1'b0;
      base_rd_s5_q <= 1'b0;
    end else begin
      base_rd_s4_q <= base_re;
      base_rd_s5_q <= base_rd_s4_q;
    end
  end

  // Place the price against the base in S5
  assign price_s5     = pipe.s[5].evt.price;
  assign price_ext_s5 = {price_s5[PRICE_W-1], price_s5};
  assign base_ext_s5  = {base_rdata[PRICE_W-1], base_rdata};
  assign offset_s5    = price_s5[OFFSET_W-1:0] - base_rdata[OFFSET_W-1:0];

  // Check the range without the full subtract
  // The range is a power of two, so the price is in range exactly when the high parts of price
  // and base are equal, or the price's is one more and the low parts borrow. Synthesis built
  // the 33-bit subtract as one ripple chain from the base RAM, which missed the clock.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HIGH_W; bit_index++) begin
      logic [HIGH_W-1:0] below;
      below = ~({HIGH_W{1'b1}} << bit_index);
      base_high_next[bit_index] = base_ext_s5[TICKS_W+bit_index]
                                ^ ((base_ext_s5[DIFF_W-1:TICKS_W] & below) == below);
    end
  end

  assign price_high_s5 = price_ext_s5[DIFF_W-1:TICKS_W];
  assign low_borrow_s5 = price_ext_s5[TICKS_W-1:0] < base_ext_s5[TICKS_W-1:0];
  assign in_range_s5 = low_borrow_s5 ? (price_high_s5 == base_high_next)
                                     : (price_high_s5 == base_ext_s5[DIFF_W-1:TICKS_W]);

  always_comb begin
    book.base     = '0;
    book.offset   = '0;
    book.price_ok = 1'b0;
    if (base_rd_s5_q) begin
      book.base     = base_rdata;
      book.offset   = offset_s5;
      book.price_ok = in_range_s5;
    end
  end

  // Walk both RAMs to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q   <= 1'b1;
      walk_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (walking_q) begin
      if (walk_row_q == WALK_W'(WALK_ROWS - 1)) begin
        walking_q   <= 1'b0;
        init_done_q <= 1'b1;
      end else begin
        walk_row_q <= walk_row_q + 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // Serve directory registers
  // A write of the entry that a held CLEAR has yet to read waits, because the CLEAR was taken
  // before it and must resolve through the old entry.
  assign dir_write_wait = evt.clear_wait && (evt.clear_wait_locate == cfg.dir_locate);

  gob_ingress_access #(
      .STEAL_AFTER(DIR_STEAL_AFTER)
  ) u_dir_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (init_done_q),
      .write_wait (dir_write_wait),
      .req        (cfg.dir_req),
      .we         (cfg.dir_we),
      .ack        (cfg.dir_ack),
      .write_go   (dir_write_go),
      .re2        (dir_re2),
      .gnt2       (dir_gnt2),
      .steal      (dir_steal),
      .steal_taken(dir_steal_taken)
  );

  assign cfg_dir_lane  = cfg.dir_locate[DIR_LANE_W-1:0];
  assign dir_row_cfg   = gob_dir_row_t'(dir_rdata2);
  assign cfg.dir_rdata = dir_row_cfg[cfg_dir_lane];

  // Write the directory, walk first
  always_comb begin
    dir_we    = dir_write_go;
    dir_waddr = cfg.dir_locate[DIR_INDEX_W-1:DIR_LANE_W];
    dir_wdata = {DIR_PER_ROW{cfg.dir_wdata}};
    dir_wmask = '0;
    dir_wmask[cfg_dir_lane] = 1'b1;
    if (walking_q) begin
      dir_we    = (32'(walk_row_q) < DIR_ROWS);
      dir_waddr = walk_row_q[DIR_ROW_AW-1:0];
      dir_wdata = '0;
      dir_wmask = '1;
    end
  end

  gob_ram_1r1w #(
      .DEPTH   (DIR_ROWS),
      .WIDTH   (DIR_ROW_W),
      .LANES   (DIR_PER_ROW),
      .READ2   (1'b1),
      .SUBBANKS(DIR_SUBBANKS)
  ) u_dir_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (dir_re),
      .raddr (dir_raddr),
      .rdata (dir_rdata),
      .re2   (dir_re2),
      .raddr2(cfg.dir_locate[DIR_INDEX_W-1:DIR_LANE_W]),
      .gnt2  (dir_gnt2),
      .rdata2(dir_rdata2),
      .we    (dir_we),
      .waddr (dir_waddr),
      .wdata (dir_wdata),
      .wmask (dir_wmask)
  );

  // Serve base registers
  gob_ingress_access #(
      .STEAL_AFTER(BASE_STEAL_AFTER)
  ) u_base_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (init_done_q),
      .write_wait (1'b0),
      .req        (cfg.base_req),
      .we         (cfg.base_we),
      .ack        (cfg.base_ack),
      .write_go   (base_write_go),
      .re2        (base_re2),
      .gnt2       (base_gnt2),
      .steal      (base_steal),
      .steal_taken(evt.steal_placed)
  );

  assign cfg.base_rdata = base_rdata2;

  // Write the bases, walk first
  always_comb begin
    base_we    = base_write_go;
    base_waddr = cfg.base_book;
    base_wdata = cfg.base_wdata;
    if (walking_q) begin
      base_we    = (32'(walk_row_q) < NUM_BOOKS);
      base_waddr = walk_row_q[BOOK_W-1:0];
      base_wdata = '0;
    end
  end

  gob_ram_1r1w #(
      .DEPTH   (NUM_BOOKS),
      .WIDTH   (PRICE_W),
      .LANES   (1),
      .READ2   (1'b1),
      .SUBBANKS(BASE_SUBBANKS)
  ) u_base_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (base_re),
      .raddr (base_raddr),
      .rdata (base_rdata),
      .re2   (base_re2),
      .raddr2(cfg.base_book),
      .gnt2  (base_gnt2),
      .rdata2(base_rdata2),
      .we    (base_we),
      .waddr (base_waddr),
      .wdata (base_wdata),
      .wmask (1'b1)
  );

endmodule
