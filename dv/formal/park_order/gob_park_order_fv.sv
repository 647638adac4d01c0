// Park order proof harness

module gob_park_order_fv
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event input: type ADD, REPLACE or CLEAR, and the book
    input logic              s_axis_tvalid,
    input logic [       1:0] beat_kind,
    input logic [BOOK_W-1:0] beat_book,

    // Engine requests, claims and releases
    input logic [    ENGINES-1:0] eng_req,
    input logic [            1:0] claim_req,
    input logic [     BOOK_W-1:0] claim_book0,
    input logic [     BOOK_W-1:0] claim_book1,
    input logic [PARK_QUEUES-1:0] claim_release,
    input logic [PARK_QUEUES-1:0] clear_release,

    // Book under watch, held for the whole trace
    input logic [BOOK_W-1:0] watch_book
);

  localparam int unsigned VERSION_W = 4;

  gob_evt_if evt_bus ();
  gob_eng_if eng_bus ();
  gob_claim_if claim_bus ();
  gob_clear_if clear_bus ();
  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_bookst_if bookst_bus ();
  gob_ord_if ord_bus ();
  gob_level_if level_bus ();
  gob_stat_if stat_bus ();

  logic                       first_q = 1'b1;
  logic                       tready_q;
  logic                       fire;
  logic                       evt_valid_q;
  gob_event_t                 evt_q;
  logic                       held_q;
  gob_event_t                 held_beat_q;
  logic       [   BOOK_W-1:0] watch_book_q;
  logic       [VERSION_W-1:0] version_q;
  logic       [VERSION_W-1:0] passed_q;
  logic       [  ENGINES-1:0] eng_wait_q;
  logic       [          1:0] claim_wait_q;
  logic       [   BOOK_W-1:0] claim_book_q   [2];
  logic                       watch_pass;
  gob_event_t                 beat;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // Hold the watched book
  always_ff @(posedge clk) begin
    watch_book_q <= watch_book;
  end

  always_comb begin
    assume (first_q || watch_book == watch_book_q);
  end

  // Model the ingress handshake: tready registered from the plan, a refused beat held
  assign fire = s_axis_tvalid && tready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q    <= 1'b0;
      evt_valid_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      tready_q    <= evt_bus.accept_next;
      evt_valid_q <= fire;
      held_q      <= s_axis_tvalid && !tready_q;
    end
    held_beat_q <= beat;
    if (fire) begin
      evt_q <= beat;
    end
  end

  always_comb begin
    assume (!held_q || (s_axis_tvalid && beat == held_beat_q));
  end

  assign evt_bus.valid          = evt_valid_q;
  assign evt_bus.evt            = evt_q;
  assign evt_bus.beat_accept    = fire;
  assign evt_bus.replace_accept = fire && beat.etype == EV_REPLACE;
  assign evt_bus.clear_accept   = fire && beat.etype == EV_CLEAR;
  assign evt_bus.held_not_clear = s_axis_tvalid && !tready_q && beat.etype != EV_CLEAR;

  // Build beats from the fields that steer parking, numbering the watched book's beats
  // Every other field is a constant, so the solver carries no state for it.
  always_comb begin
    beat        = '0;
    beat.etype  = (beat_kind == 2'd1) ? EV_REPLACE : (beat_kind == 2'd2) ? EV_CLEAR : EV_ADD;
    beat.locate = LOCATE_W'(beat_book);
    if (beat_book == watch_book_q) begin
      beat.seq = SEQ_W'(version_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version_q <= '0;
    end else if (fire && beat.locate[BOOK_W-1:0] == watch_book_q) begin
      version_q <= version_q + 1'b1;
    end
  end

  // Resolve every event to the book of its locate
  assign book_bus.tracked    = 1'b1;
  assign book_bus.book       = pipe.s[3].evt.locate[BOOK_W-1:0];
  assign book_bus.gap        = 1'b0;
  assign book_bus.offset     = '0;
  assign book_bus.price_ok   = 1'b0;
  assign book_bus.base       = '0;

  assign bookst_bus.epoch_s3 = '0;

  assign ord_bus.exc         = EXC_NONE;
  assign ord_bus.ord_hit     = 1'b0;
  assign ord_bus.ord_loc     = '0;
  assign ord_bus.repl_ok     = 1'b0;
  assign ord_bus.lvl_valid   = 1'b0;
  assign ord_bus.side        = 1'b0;
  assign ord_bus.offset      = '0;
  assign ord_bus.lvl_add     = 1'b0;
  assign ord_bus.lvl_qty     = '0;
  assign ord_bus.lvl_cnt     = 1'b0;

  assign level_bus.valid     = 1'b0;
  assign level_bus.old_level = '0;
  assign level_bus.new_level = '0;
  assign level_bus.overflow  = 1'b0;
  assign level_bus.far_full  = 1'b0;

  // Hold each engine request and claim until its grant, and release only quiet queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_wait_q   <= '0;
      claim_wait_q <= '0;
    end else begin
      eng_wait_q   <= eng_req & ~eng_bus.gnt;
      claim_wait_q <= claim_req & ~claim_bus.claim_gnt;
    end
    claim_book_q[0] <= claim_book0;
    claim_book_q[1] <= claim_book1;
  end

  always_comb begin
    assume ((eng_wait_q & ~eng_req) == '0);
    assume ((claim_wait_q & ~claim_req) == '0);
    assume (!claim_wait_q[0] || claim_book0 == claim_book_q[0]);
    assume (!claim_wait_q[1] || claim_book1 == claim_book_q[1]);
    assume (((claim_release | clear_release) & ~claim_bus.quiet) == '0);
    assume (rst_n || (eng_req == '0 && claim_req == '0));
  end

  assign eng_bus.req             = eng_req;
  assign eng_bus.cmd             = '{default: '0};
  assign claim_bus.claim_req     = claim_req;
  assign claim_bus.claim_book[0] = claim_book0;
  assign claim_bus.claim_book[1] = claim_book1;
  assign claim_bus.release_queue = claim_release;
  assign clear_bus.release_queue = clear_release;

  // Unit under proof
  gob_hazard u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(1'b1),
      .evt      (evt_bus.hazard),
      .eng      (eng_bus.hazard),
      .claim    (claim_bus.hazard),
      .clear    (clear_bus.hazard),
      .pipe     (pipe.hazard),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.reader),
      .ord      (ord_bus.reader),
      .level    (level_bus.reader),
      .stat     (stat_bus.hazard)
  );

  // Count the watched book's events as they leave S3 unparked
  assign watch_pass = pipe.s[4].valid && pipe.s[4].kind == SLOT_EVENT && pipe.s[4].tracked
                   && pipe.s[4].book == watch_book_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (watch_pass) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // Pass the watched book's events in arrival order, each once
  always_comb begin
    if (rst_n && watch_pass) begin
      a_in_order : assert (pipe.s[4].evt.seq[VERSION_W-1:0] == passed_q);
    end
  end

`ifdef GOB_FV_COVER
  // Reach a replay of the watched book, a CLEAR binding its queue again and a replay caught again
  always_comb begin
    c_caught : cover (rst_n && pipe.s[4].replay && pipe.s[4].parked);
    c_replayed : cover (rst_n && watch_pass && pipe.s[4].replay);
    c_rebound :
    cover (rst_n && pipe.s[3].valid && pipe.s[3].replay && pipe.s[3].evt.etype == EV_CLEAR);
  end
`endif

endmodule
