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

    // Writes and claims that make the swept row out of date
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

    // Epoch of one book at a time, and the end of each pass
    output logic [ BOOK_W-1:0] epoch_book,
    input  logic [EPOCH_W-1:0] epoch,
    output logic               pass
);

  typedef enum logic [2:0] {
    SW_READ,
    SW_WAIT,
    SW_CHECK,
    SW_WRITE
  } sweep_state_e;

  sweep_state_e                    state_q;
  logic           [FAR_BANK_W-1:0] bank_q;
  far_row_t                        row_q;
  logic           [ FAR_WAY_W-1:0] way_q;
  gob_far_entry_t                  tag_q       [FAR_WAYS];
  logic           [  FAR_WAYS-1:0] stale_q;
  logic                            dirty_q;
  logic                            row_pending;
  logic                            row_claimed;
  logic                            row_read;
  logic                            last_row;

  assign req  = init_done && state_q == SW_READ;
  assign bank = bank_q;
  assign row  = row_q;

  // Writes waiting or planned for the swept row
  always_comb begin
    row_pending = 1'b0;
    for (int unsigned index = 0; index < WBUF_DEPTH; index++) begin
      if (pending[bank_q][index].valid && pending[bank_q][index].row == row_q) begin
        row_pending = 1'b1;
      end
    end
  end

  assign row_claimed = (plan_valid && plan_bank == bank_q && plan_row == row_q)
                    || (claim_valid && claim_bank == bank_q && claim_row == row_q);
  assign row_read = s10_rd && s10_rows[bank_q] == row_q;

  assign last_row = row_q == far_row_t'(FAR_ROWS - 1);

  // Look up the epoch of one way's book a cycle
  assign epoch_book = tag_q[way_q].book;

  // The main slot in S10 writes its row directly in the next cycle, so a row it reads is
  // never freed in the same cycle from the buffer.
  assign push = state_q == SW_WRITE && push_ok && !dirty_q && !row_claimed && !row_read
             && stale_q != '0;

  always_comb begin
    push_write       = '0;
    push_write.valid = 1'b1;
    push_write.row   = row_q;
    push_write.mask  = stale_q;
  end

  // Read a row, check its ways, free the stale ones, then go on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SW_READ;
      bank_q  <= '0;
      row_q   <= '0;
      way_q   <= '0;
      stale_q <= '0;
      dirty_q <= 1'b0;
      pass    <= 1'b0;
    end else begin
      pass <= 1'b0;
      case (state_q)
        SW_READ: begin
          if (gnt) begin
            state_q <= SW_WAIT;
          end
        end
        SW_WAIT: begin
          if (data_valid) begin
            state_q <= SW_CHECK;
            way_q   <= '0;
            stale_q <= '0;
            dirty_q <= row_pending || row_claimed;
          end
        end
        SW_CHECK: begin
          dirty_q <= dirty_q || row_claimed;
          if (tag_q[way_q].valid && tag_q[way_q].epoch != epoch) begin
            stale_q[way_q] <= 1'b1;
          end
          way_q <= way_q + 1'b1;
          if (way_q == FAR_WAY_W'(FAR_WAYS - 1)) begin
            state_q <= SW_WRITE;
          end
        end
        SW_WRITE: begin
          if (dirty_q || row_claimed || row_read) begin
            state_q <= SW_READ;
          end else if (stale_q == '0 || push_ok) begin
            state_q <= SW_READ;
            row_q   <= row_q + 1'b1;
            if (last_row) begin
              bank_q <= bank_q + 1'b1;
              if (bank_q == FAR_BANK_W'(FAR_BANKS - 1)) begin
                pass <= 1'b1;
              end
            end
          end
        end
        default: state_q <= SW_READ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SW_WAIT && data_valid) begin
      tag_q <= entries;
    end
  end

endmodule
