// Book states, epochs and rebuilds

module gob_snap
  import gob_pkg::*;
#(
    parameter bit FAR_LEVELS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    gob_pipe_if.unit    pipe,
    gob_book_if.reader  book,
    gob_bookst_if.snap  bookst,
    gob_bookctl_if.snap bookctl,
    gob_clear_if.snap   clear,
    gob_eng_if.engine   eng
);

  localparam int unsigned CHANGE_W = EPOCH_W;
  localparam logic [CHANGE_W:0] EPOCH_BUDGET = (CHANGE_W + 1)'((2 ** EPOCH_W) - 1);
  localparam int unsigned DRAIN_CYCLES = 11;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned LAST_ROW = LVL_ROWS_PER_WIN - 1;

  typedef enum logic [2:0] {
    RB_IDLE,
    RB_QUIET,
    RB_EPOCH,
    RB_ZERO,
    RB_DRAIN,
    RB_RELEASE
  } gob_rebuild_e;

  typedef struct packed {
    gob_state_e state;
    logic       stale_flag;
  } gob_book_step_t;

  // Book state, in flops
  gob_state_e     [  NUM_BOOKS-1:0]               state_q;
  logic           [  NUM_BOOKS-1:0]               stale_flag_q;
  logic           [  NUM_BOOKS-1:0][ EPOCH_W-1:0] epoch_q;
  logic           [  NUM_BOOKS-1:0][CHANGE_W-1:0] changes_now_q;
  logic           [  NUM_BOOKS-1:0][CHANGE_W-1:0] changes_prev_q;
  gob_state_e     [  NUM_BOOKS-1:0]               state_d;
  logic           [  NUM_BOOKS-1:0]               stale_flag_d;
  logic           [  NUM_BOOKS-1:0]               advance_here;
  gob_book_step_t                                 step_s11;
  gob_book_step_t                                 step_ctl;

  // Slot in S12 and its book read at S11
  gob_state_e                                     before_s12_q;
  logic                                           flag_before_s12_q;
  logic                                           act_s12;
  logic                                           clear_s12;
  logic                                           live_s12;
  logic                                           apply_s12;
  logic                                           cause_s12;
  gob_state_e                                     after_s12;
  logic                                           flag_after_s12;
  logic           [     BOOK_W-1:0]               book_s12;

  // Causes that do not come with a slot
  logic                                           ctl_go;
  logic                                           ctl_stale;
  logic                                           rc_stale;
  logic           [     BOOK_W-1:0]               rc_stale_book;
  logic                                           ctl_ack_q;
  gob_state_e                                     ctl_state_q;
  logic           [    EPOCH_W-1:0]               ctl_epoch_q;
  logic                                           ctl_flag_q;

  // Sweep passes
  logic                                           ord_started_q;
  logic                                           ord_done_q;
  logic                                           far_started_q;
  logic                                           far_done_q;
  logic                                           far_pass;
  logic                                           ord_done;
  logic                                           far_done;
  logic                                           boundary;

  // Rebuilds, one per park queue
  gob_rebuild_e   [PARK_QUEUES-1:0]               rebuild_q;
  logic           [PARK_QUEUES-1:0][  BOOK_W-1:0] rebuild_book_q;
  logic           [PARK_QUEUES-1:0][ DRAIN_W-1:0] drain_q;
  logic           [PARK_QUEUES-1:0][CHANGE_W-1:0] held_now_q;
  logic           [PARK_QUEUES-1:0][CHANGE_W-1:0] held_prev_q;
  logic           [PARK_QUEUES-1:0]               budget_ok;
  logic                                           advance;
  logic           [     BOOK_W-1:0]               advance_book;
  logic           [PARK_QUEUES-1:0]               release_q;

  // Engine port, one rebuild at a time
  logic                                           eng_busy_q;
  logic           [   PARK_Q_W-1:0]               eng_owner_q;
  logic           [ LVL_RROW_W-1:0]               eng_row_q;
  logic           [PARK_QUEUES-1:0]               eng_want;
  logic           [PARK_QUEUES-1:0]               eng_pick;
  logic                                           eng_start;
  logic                                           eng_gnt;
  logic                                           eng_last;
  gob_eng_cmd_t                                   eng_cmd;

  // Classify the slot in S12
  assign book_s12 = pipe.s[12].book;
  assign act_s12   = pipe.s[12].valid && pipe.s[12].tracked && !pipe.s[12].parked
                  && (pipe.s[12].kind == SLOT_EVENT || pipe.s[12].kind == SLOT_REPLACE_ADD);
  assign clear_s12 = act_s12 && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].evt.etype == EV_CLEAR;
  assign live_s12 = act_s12 && pipe.s[12].kind == SLOT_EVENT && pipe.s[12].evt.etype == EV_LIVE;
  assign cause_s12 = act_s12 && (pipe.s[12].exc == EXC_PRICE_RANGE || pipe.s[12].lvl_overflow
                               || pipe.s[12].far_full);

  // Apply a CLEAR with the first engine slot of its rebuild
  // The CLEAR's own slot changes nothing, because the book keeps its old state, flag and epoch
  // until its older slots and held far pulls are done and the epoch budget allows the advance.
  assign apply_s12 = pipe.s[12].valid && pipe.s[12].kind == SLOT_ENGINE
                  && pipe.s[12].engine == ENG_SNAP && pipe.s[12].eng.side_zero;

  // Apply the slot to its book
  always_comb begin
    after_s12      = before_s12_q;
    flag_after_s12 = flag_before_s12_q;
    if (apply_s12) begin
      after_s12      = ST_BUILDING;
      flag_after_s12 = 1'b0;
    end else if (live_s12 && before_s12_q == ST_BUILDING) begin
      after_s12      = flag_before_s12_q ? ST_STALE : ST_LIVE;
      flag_after_s12 = 1'b0;
    end else if (cause_s12) begin
      if (before_s12_q == ST_BUILDING) begin
        flag_after_s12 = 1'b1;
      end else begin
        after_s12 = ST_STALE;
      end
    end
  end

  // Publish the state, nothing for a BUILDING book or a CLEAR
  assign bookst.state_s12 = after_s12;
  assign bookst.quiet_s12 = after_s12 == ST_BUILDING || clear_s12;
  assign bookst.state_changed_s12 = act_s12 && (after_s12 != before_s12_q)
                                 && (after_s12 != ST_BUILDING);

  // Take stale commands once per request, and engine drops in the far build
  assign ctl_go = bookctl.req && !ctl_ack_q;
  assign ctl_stale = ctl_go && bookctl.mark_stale;
  if (FAR_LEVELS) begin : g_rc_stale
    assign rc_stale      = bookst.rc_stale;
    assign rc_stale_book = bookst.rc_stale_book;
  end else begin : g_no_rc_stale
    assign rc_stale      = 1'b0;
    assign rc_stale_book = '0;
  end

  // Step the state of one book by this cycle's slot and stale causes
  // A cause without a slot lands after the S12 slot of its cycle, so it sets the flag of a
  // rebuild that this cycle's engine slot applies.
  function automatic gob_book_step_t step_book(input logic [BOOK_W-1:0] index,
                                               input gob_state_e state, input logic stale_flag);
    gob_book_step_t step;
    step.state = state;
    step.stale_flag = stale_flag;
    if ((act_s12 || apply_s12) && book_s12 == index) begin
      step.state = after_s12;
      step.stale_flag = flag_after_s12;
    end
    if ((ctl_stale && bookctl.book == index) || (rc_stale && rc_stale_book == index)) begin
      if (step.state == ST_BUILDING) begin
        step.stale_flag = 1'b1;
      end else begin
        step.state = ST_STALE;
      end
    end
    return step;
  endfunction

  // Step the state of every book
  always_comb begin
    for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
      gob_book_step_t step;
      step                = step_book(BOOK_W'(index), state_q[index], stale_flag_q[index]);
      state_d[index]      = step.state;
      stale_flag_d[index] = step.stale_flag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= '{default: ST_LIVE};
      stale_flag_q <= '0;
    end else begin
      state_q      <= state_d;
      stale_flag_q <= stale_flag_d;
    end
  end

  // Read the state of the book in S11 for its S12
  // Step the registered state of that one book rather than select from every next state, to
  // keep the wide book decode off this path. The step reads this cycle's causes outside its
  // arguments, so it sits in an always_comb, which also wakes on those reads in simulation.
  always_comb begin
    step_s11 = step_book(pipe.s[11].book, state_q[pipe.s[11].book], stale_flag_q[pipe.s[11].book]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      before_s12_q      <= ST_LIVE;
      flag_before_s12_q <= 1'b0;
    end else begin
      before_s12_q      <= step_s11.state;
      flag_before_s12_q <= step_s11.stale_flag;
    end
  end

  // Look up epochs
  // The S3 epoch is looked up for the book of every directory lane and picked after, because
  // the lane select and the fan-out of the resolved book would otherwise sit ahead of this
  // select, on the order table's S3 compare.
  always_comb begin
    logic [EPOCH_W-1:0] picked;
    picked = '0;
    for (int unsigned lane = 0; lane < DIR_PER_ROW; lane++) begin
      picked = picked | (book.lane_pick[lane] ? epoch_q[book.lane_book[lane]] : '0);
    end
    bookst.epoch_s3 = (book.lane_pick != '0) ? picked : epoch_q[book.other_book];
  end

  for (genvar lookup = 0; lookup < ORD_SWEEP_LOOKUPS; lookup++) begin : g_sweep_epoch
    assign bookst.sweep_epoch[lookup] = epoch_q[bookst.sweep_book[lookup]];
  end
  for (genvar lookup = 0; lookup < FAR_SWEEP_LOOKUPS; lookup++) begin : g_far_sweep_epoch
    assign bookst.far_sweep_epoch[lookup] = epoch_q[bookst.far_sweep_book[lookup]];
  end
  assign bookst.rc_epoch = epoch_q[bookst.rc_book];

  // Find pass boundaries
  // A pass that was under way at the last boundary may have passed an entry before its epoch
  // changed, so only a pass that began at or after the boundary counts.
  if (FAR_LEVELS) begin : g_far_pass
    assign far_pass = bookst.far_sweep_pass;
  end else begin : g_no_far_pass
    assign far_pass = 1'b0;
  end
  assign ord_done = ord_done_q || (bookst.sweep_pass && ord_started_q);
  assign far_done = !FAR_LEVELS || far_done_q || (far_pass && far_started_q);
  assign boundary = ord_done && far_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ord_started_q <= 1'b1;
      ord_done_q    <= 1'b0;
      far_started_q <= 1'b1;
      far_done_q    <= 1'b0;
    end else if (boundary) begin
      ord_started_q <= bookst.sweep_pass;
      ord_done_q    <= 1'b0;
      far_started_q <= far_pass;
      far_done_q    <= 1'b0;
    end else begin
      ord_started_q <= ord_started_q || bookst.sweep_pass;
      ord_done_q    <= ord_done;
      far_started_q <= far_started_q || far_pass;
      far_done_q    <= far_done;
    end
  end

  // Hold the counts of each rebuild's book as they will stand next cycle
  // The book of a rebuild is fixed from its bind, two cycles before it can reach RB_EPOCH, so
  // the book-indexed read happens a cycle ahead and the budget check sees only these flops.
  for (genvar queue = 0; queue < PARK_QUEUES; queue++) begin : g_held
    logic [CHANGE_W-1:0] now_count;
    logic [CHANGE_W-1:0] prev_count;
    logic                same_book;

    assign now_count  = changes_now_q[rebuild_book_q[queue]];
    assign prev_count = changes_prev_q[rebuild_book_q[queue]];
    assign same_book  = advance && advance_book == rebuild_book_q[queue];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_now_q[queue]  <= '0;
        held_prev_q[queue] <= '0;
      end else begin
        held_now_q[queue]  <= (boundary ? '0 : now_count) + CHANGE_W'(same_book);
        held_prev_q[queue] <= boundary ? now_count : prev_count;
      end
    end
  end

  // Check the epoch budget of each waiting rebuild
  for (genvar queue = 0; queue < PARK_QUEUES; queue++) begin : g_budget
    assign budget_ok[queue] = ({1'b0, held_now_q[queue]} + {1'b0, held_prev_q[queue]})
                            < EPOCH_BUDGET;
  end

  // Advance the epoch where the CLEAR is applied
  // The advance comes some cycles after the budget check. A boundary in between only drops the
  // older count from the sum, so the advance still stays within the budget.
  assign advance      = apply_s12;
  assign advance_book = book_s12;

  // Decode the advancing book once for every book's epoch and count
  always_comb begin
    for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
      advance_here[index] = advance && advance_book == BOOK_W'(index);
    end
  end

  // Count epoch changes over the current and previous pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q        <= '0;
      changes_now_q  <= '0;
      changes_prev_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_BOOKS; index++) begin
        if (boundary) begin
          changes_prev_q[index] <= changes_now_q[index];
        end
        if (advance_here[index]) begin
          epoch_q[index]       <= epoch_q[index] + 1'b1;
          changes_now_q[index] <= (boundary ? '0 : changes_now_q[index]) + 1'b1;
        end else if (boundary) begin
          changes_now_q[index] <= '0;
        end
      end
    end
  end

  // Hand the engine port to the lowest rebuild that waits for it
  for (genvar queue = 0; queue < PARK_QUEUES; queue++) begin : g_eng_want
    assign eng_want[queue] = rebuild_q[queue] == RB_ZERO;
  end

  assign eng_pick  = eng_want & (~eng_want + 1'b1);
  assign eng_start = !eng_busy_q && eng_want != '0;
  assign eng_gnt   = eng_busy_q && eng.gnt[ENG_SNAP];
  assign eng_last  = eng_gnt && eng_row_q == LVL_RROW_W'(LAST_ROW);

  // Zero the bitmap, top-N and far counts with row 0, then every other level row
  always_comb begin
    eng_cmd           = '0;
    eng_cmd.book      = rebuild_book_q[eng_owner_q];
    eng_cmd.lvl_we    = 1'b1;
    eng_cmd.lvl_zero  = 1'b1;
    eng_cmd.wrow      = eng_row_q;
    eng_cmd.side_zero = eng_row_q == '0;
  end

  assign eng.req[ENG_SNAP] = eng_busy_q;
  assign eng.cmd[ENG_SNAP] = eng_cmd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_busy_q  <= 1'b0;
      eng_owner_q <= '0;
      eng_row_q   <= '0;
    end else if (eng_start) begin
      eng_busy_q <= 1'b1;
      eng_row_q  <= '0;
      for (int unsigned queue = 0; queue < PARK_QUEUES; queue++) begin
        if (eng_pick[queue]) begin
          eng_owner_q <= PARK_Q_W'(queue);
        end
      end
    end else if (eng_gnt) begin
      eng_row_q <= eng_row_q + 1'b1;
      if (eng_last) begin
        eng_busy_q <= 1'b0;
      end
    end
  end

  // Step each rebuild
  for (genvar queue = 0; queue < PARK_QUEUES; queue++) begin : g_rebuild
    logic bind_here;
    logic last_here;

    assign bind_here = clear_s12 && pipe.s[12].park_queue == PARK_Q_W'(unsigned'(queue));
    assign last_here = eng_last && eng_owner_q == PARK_Q_W'(unsigned'(queue));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rebuild_q[queue]      <= RB_IDLE;
        rebuild_book_q[queue] <= '0;
        drain_q[queue]        <= '0;
        release_q[queue]      <= 1'b0;
      end else begin
        release_q[queue] <= 1'b0;
        case (rebuild_q[queue])
          RB_IDLE: begin
            if (bind_here) begin
              rebuild_q[queue]      <= RB_QUIET;
              rebuild_book_q[queue] <= book_s12;
            end
          end
          RB_QUIET: begin
            if (clear.quiet[queue] && !bookst.clear_hold[queue]) begin
              rebuild_q[queue] <= RB_EPOCH;
            end
          end
          RB_EPOCH: begin
            if (budget_ok[queue]) begin
              rebuild_q[queue] <= RB_ZERO;
            end
          end
          RB_ZERO: begin
            if (last_here) begin
              rebuild_q[queue] <= RB_DRAIN;
              drain_q[queue]   <= DRAIN_W'(DRAIN_CYCLES);
            end
          end
          // Release once the last engine slot has passed S12
          RB_DRAIN: begin
            drain_q[queue] <= drain_q[queue] - 1'b1;
            if (drain_q[queue] == DRAIN_W'(1'b1)) begin
              rebuild_q[queue] <= RB_RELEASE;
              release_q[queue] <= 1'b1;
            end
          end
          RB_RELEASE: begin
            rebuild_q[queue] <= RB_IDLE;
          end
          default: rebuild_q[queue] <= RB_IDLE;
        endcase
      end
    end
  end

  assign clear.release_queue = release_q;

  // Answer register requests
  assign step_ctl = step_book(bookctl.book, state_q[bookctl.book], stale_flag_q[bookctl.book]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_ack_q   <= 1'b0;
      ctl_state_q <= ST_LIVE;
      ctl_epoch_q <= '0;
      ctl_flag_q  <= 1'b0;
    end else begin
      ctl_ack_q <= ctl_go;
      if (ctl_go) begin
        ctl_state_q <= step_ctl.state;
        ctl_epoch_q <= epoch_q[bookctl.book] + EPOCH_W'(advance && advance_book == bookctl.book);
        ctl_flag_q  <= step_ctl.stale_flag;
      end
    end
  end

  assign bookctl.ack           = ctl_ack_q;
  assign bookctl.state         = ctl_state_q;
  assign bookctl.epoch         = ctl_epoch_q;
  assign bookctl.rebuild_stale = ctl_flag_q;

endmodule
