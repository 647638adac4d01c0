// Far store stale-epoch sweeper

module gob_far_sweep
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Reads through the engine port when no engine asks
    output logic                            req,
    output logic           [FAR_BANK_W-1:0] bank,
    output far_row_t                        row,
    input  logic                            gnt,
    input  logic                            data_valid,
    input  gob_far_entry_t                  entries   [FAR_WAYS],

    // Writes and claims that make a swept row out of date
    input gob_far_write_t                  pending    [FAR_BANKS][WBUF_DEPTH],
    input logic                            plan_valid,
    input logic           [FAR_BANK_W-1:0] plan_bank,
    input far_row_t                        plan_row,
    input logic                            claim_valid,
    input logic           [FAR_BANK_W-1:0] claim_bank,
    input far_row_t                        claim_row,
    input logic                            s10_rd,
    input far_row_t                        s10_rows   [FAR_BANKS],

    // Free the stale ways through the bank buffer
    input  logic           push_ok,
    output logic           push,
    output gob_far_write_t push_write,

    // Epochs of the books of one row, and the end of each pass
    output logic [FAR_SWEEP_LOOKUPS-1:0][ BOOK_W-1:0] epoch_book,
    input  logic [FAR_SWEEP_LOOKUPS-1:0][EPOCH_W-1:0] epoch,
    output logic                                      pass
);

  localparam far_row_t LAST_ROW = far_row_t'(FAR_ROWS - 1);
  localparam logic [FAR_BANK_W-1:0] LAST_BANK = FAR_BANK_W'(FAR_BANKS - 1);

  // Rows in flight, read (R1), data (R2), epoch check (C) and clear (W)
  logic           [FAR_BANK_W-1:0] bank_q;
  far_row_t                        next_q;
  logic                            issued_q;
  logic           [           2:1] read_q;
  far_row_t                        read_row_q    [     1:2];
  logic                            check_q;
  far_row_t                        check_row_q;
  logic                            check_dirty_q;
  gob_far_entry_t                  tag_q         [FAR_WAYS];
  logic                            clear_q;
  far_row_t                        clear_row_q;
  logic                            clear_dirty_q;
  logic           [  FAR_WAYS-1:0] stale_q;
  logic           [  FAR_WAYS-1:0] stale_d;
  logic                            issue;
  logic                            again;
  logic                            finish;
  logic                            stall;

  // Find waiting writes and claims on a row of the swept bank
  function automatic logic row_pending(input gob_far_write_t waiting[WBUF_DEPTH],
                                       input far_row_t swept);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
      if (waiting[index].valid && waiting[index].row == swept) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic row_claimed(
      input far_row_t swept, input logic [FAR_BANK_W-1:0] at, input logic plan_on,
      input logic [FAR_BANK_W-1:0] plan_at, input far_row_t plan_on_row, input logic claim_on,
      input logic [FAR_BANK_W-1:0] claim_at, input far_row_t claim_on_row);
    return (plan_on && plan_at == at && plan_on_row == swept)
        || (claim_on && claim_at == at && claim_on_row == swept);
  endfunction

  // Settle the oldest row
  // The main slot in S10 writes its row directly in the next cycle, so a row it reads is never
  // freed in the same cycle from the buffer. A row with no stale way needs no write and is done.
  assign again = clear_q && (stale_q != '0) && (clear_dirty_q || row_claimed(
      clear_row_q, bank_q, plan_valid, plan_bank, plan_row, claim_valid, claim_bank, claim_row
  ) || (s10_rd && s10_rows[bank_q] == clear_row_q));
  assign push = clear_q && (stale_q != '0) && !again && push_ok;
  assign finish = clear_q && ((stale_q == '0) || push);
  assign stall = clear_q && !finish;

  always_comb begin
    push_write       = '0;
    push_write.valid = 1'b1;
    push_write.row   = clear_row_q;
    push_write.mask  = stale_q;
  end

  // Read the next row of the bank while the rows flow
  // A bank's rows all sit in the pipeline before the next bank starts, because the bank output
  // also selects the buffer of the clear.
  assign req   = init_done && !issued_q && !stall;
  assign bank  = bank_q;
  assign row   = next_q;
  assign issue = req && gnt;

  // Look up the epochs of the row's books, one way each
  always_comb begin
    for (int unsigned way = 0; way < FAR_WAYS; way++) begin
      epoch_book[way] = tag_q[way].book;
      stale_d[way]    = tag_q[way].valid && tag_q[way].epoch != epoch[way];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q        <= '0;
      next_q        <= '0;
      issued_q      <= 1'b0;
      read_q        <= '0;
      check_q       <= 1'b0;
      clear_q       <= 1'b0;
      check_dirty_q <= 1'b0;
      clear_dirty_q <= 1'b0;
      stale_q       <= '0;
      pass          <= 1'b0;
      read_row_q[1] <= '0;
      read_row_q[2] <= '0;
      check_row_q   <= '0;
      clear_row_q   <= '0;
    end else if (stall) begin
      // Drop the younger reads and wait on the oldest row, or read it again
      pass     <= 1'b0;
      read_q   <= '0;
      check_q  <= 1'b0;
      clear_q  <= !again;
      next_q   <= again ? clear_row_q : clear_row_q + 1'b1;
      issued_q <= !again && clear_row_q == LAST_ROW;
    end else begin
      pass <= 1'b0;
      read_q <= {read_q[1], issue};
      read_row_q[1] <= next_q;
      read_row_q[2] <= read_row_q[1];
      check_q <= read_q[2];
      check_row_q <= read_row_q[2];
      check_dirty_q <= row_pending(
          pending[bank_q], read_row_q[2]
      ) || row_claimed(
          read_row_q[2], bank_q, plan_valid, plan_bank, plan_row, claim_valid, claim_bank, claim_row
      );
      clear_q <= check_q;
      clear_row_q <= check_row_q;
      clear_dirty_q <= check_dirty_q || row_claimed(
          check_row_q, bank_q, plan_valid, plan_bank, plan_row, claim_valid, claim_bank, claim_row
      );
      stale_q <= stale_d;
      if (issue) begin
        next_q   <= next_q + 1'b1;
        issued_q <= next_q == LAST_ROW;
      end

      // Go on to the next bank once its last row is settled
      if (finish && clear_row_q == LAST_ROW) begin
        bank_q   <= bank_q + 1'b1;
        issued_q <= 1'b0;
        pass     <= bank_q == LAST_BANK;
      end
    end
  end

  // Capture the row in the cycle its read returns
  always_ff @(posedge clk) begin
    for (int unsigned way = 0; way < FAR_WAYS; way++) begin
      tag_q[way]       <= entries[way];
      tag_q[way].valid <= read_q[2] && data_valid && entries[way].valid;
    end
  end

endmodule
