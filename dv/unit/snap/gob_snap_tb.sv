// Book state unit test

module gob_snap_tb;
  import gob_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned TRAFFIC_CYCLES = 20_000;

  logic clk;
  logic rst_n;

  gob_pipe_if pipe ();
  gob_book_if book ();
  gob_bookst_if bookst ();
  gob_bookctl_if bookctl ();

  int unsigned errors;
  int unsigned cycle;
  int unsigned marks;
  int unsigned commands;

  // Reference book states, changed at the clock edge as in the design
  gob_state_e  model_state  [NUM_BOOKS];
  logic        pending_mark;
  int unsigned pending_book;
  gob_state_e  go_state;

  gob_snap dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe   (pipe.unit),
      .book   (book.reader),
      .bookst (bookst.snap),
      .bookctl(bookctl.snap)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL gob_snap_tb: watchdog after %0d cycles", cycle);
    end
  end

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      errors++;
      if (errors < 20) begin
        $error("%s: got %0d, expected %0d (cycle %0d)", what, got, want, cycle);
      end
    end
  endtask

  // One slot in S12 and one book lookup each cycle
  task automatic drive_slot();
    gob_slot_t slot;
    slot = '0;
    slot.valid = ($urandom_range(0, 3) != 0);
    slot.kind = ($urandom_range(0, 7) == 0) ? SLOT_REPLACE_ADD : SLOT_EVENT;
    slot.tracked = ($urandom_range(0, 3) != 0);
    slot.parked = ($urandom_range(0, 15) == 0);
    slot.book = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    slot.exc = ($urandom_range(0, 199) == 0) ? EXC_PRICE_RANGE : gob_exc_e'($urandom_range(0, 3));
    slot.lvl_overflow = ($urandom_range(0, 299) == 0);
    pipe.s[12] = slot;
    book.book = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
    bookst.sweep_book = BOOK_W'($urandom_range(0, NUM_BOOKS - 1));
  endtask

  // Compare the S12 state while the slot waits for its edge
  task automatic check_slot();
    gob_slot_t  slot;
    logic       mark;
    gob_state_e after;
    slot = pipe.s[12];
    mark  = slot.valid && slot.tracked && !slot.parked
         && (slot.exc == EXC_PRICE_RANGE || slot.lvl_overflow);
    after = mark ? ST_STALE : model_state[slot.book];
    check("state_s12", 32'(bookst.state_s12), 32'(after));
    check("state_changed_s12", 32'(bookst.state_changed_s12),
          32'(mark && model_state[slot.book] != ST_STALE));
    check("epoch_s3", 32'(bookst.epoch_s3), 32'd0);
    check("sweep_epoch", 32'(bookst.sweep_epoch), 32'd0);
    pending_mark = mark;
    pending_book = slot.book;
    marks += mark;
  endtask

  always @(posedge clk) begin
    if (rst_n && bookctl.req && !bookctl.ack) begin
      go_state = bookctl.mark_stale ? ST_STALE : model_state[bookctl.book];
      if (bookctl.mark_stale) begin
        model_state[bookctl.book] = ST_STALE;
        commands++;
      end
    end
    if (rst_n && pending_mark) begin
      model_state[pending_book] = ST_STALE;
    end
    pending_mark = 1'b0;
  end

  // Slots, checked every cycle
  always begin
    @(negedge clk);
    if (rst_n) begin
      drive_slot();
      #1 check_slot();
    end
  end

  // Register request held until acknowledged
  task automatic request(input logic mark_stale, input int unsigned book_index,
                         output gob_state_e state, output logic [EPOCH_W-1:0] epoch);
    bookctl.req        = 1'b1;
    bookctl.mark_stale = mark_stale;
    bookctl.book       = BOOK_W'(book_index);
    do @(negedge clk); while (!bookctl.ack);
    state = bookctl.state;
    epoch = bookctl.epoch;
    check("state read", 32'(state), 32'(go_state));
    @(posedge clk);
    #1 bookctl.req = 1'b0;
  endtask

  // Test sequence
  initial begin
    gob_state_e                state;
    logic        [EPOCH_W-1:0] epoch;
    int unsigned               book_index;

    errors       = 0;
    cycle        = 0;
    pending_mark = 1'b0;
    marks        = 0;
    commands     = 0;
    rst_n        = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      pipe.s[stage] = '0;
    end
    book.book          = '0;
    bookst.sweep_book  = '0;
    bookctl.req        = 1'b0;
    bookctl.mark_stale = 1'b0;
    bookctl.book       = '0;
    for (int index = 0; index < NUM_BOOKS; index++) begin
      model_state[index] = ST_LIVE;
    end

    $display("gob_snap_tb: reset");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every book LIVE after reset
    $display("gob_snap_tb: book states after reset");
    for (int index = 0; index < NUM_BOOKS; index += (NUM_BOOKS > 64) ? 37 : 1) begin
      request(1'b0, index, state, epoch);
      check("state after reset", 32'(state), 32'(ST_LIVE));
      check("epoch after reset", 32'(epoch), 32'd0);
    end

    // Marks from slots and commands together
    $display("gob_snap_tb: %0d cycles of slots with stale commands", TRAFFIC_CYCLES);
    repeat (TRAFFIC_CYCLES / 8) begin
      repeat ($urandom_range(0, 8)) @(negedge clk);
      book_index = $urandom_range(0, NUM_BOOKS - 1);
      request($urandom_range(0, 3) == 0, book_index, state, epoch);
    end

    $display("gob_snap_tb: %0d marks from slots, %0d commands", marks, commands);
    if (marks == 0 || commands == 0) begin
      errors++;
      $error("traffic did not reach every case");
    end

    // Reset brings every book back to LIVE
    $display("gob_snap_tb: reset again");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    for (int index = 0; index < NUM_BOOKS; index++) begin
      model_state[index] = ST_LIVE;
    end
    pipe.s[12] = '0;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    request(1'b0, book_index, state, epoch);
    check("state after second reset", 32'(state), 32'(ST_LIVE));

    if (errors == 0) begin
      $display("PASS gob_snap_tb (%0d cycles)", cycle);
    end else begin
      $display("FAIL gob_snap_tb: %0d errors", errors);
      $fatal(1, "FAIL gob_snap_tb");
    end
    $finish;
  end

endmodule
