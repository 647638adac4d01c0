// Order table stale-epoch sweeper

module gob_ordtab_sweep
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     enable,

  // Second read port of a bank the engine leaves free
  input  logic [ORD_BANKS-1:0]     eng_re2,
  output logic                     re2,
  output logic [ORD_BANK_W-1:0]    bank,
  output logic [ORD_ROW_AW-1:0]    raddr2,
  input  logic                     gnt2,
  input  logic [ROW_W-1:0]         rdata2 [ORD_BANKS],

  // Other writes in this cycle, the main slot before its accept is known
  input  logic                     main_valid,
  input  logic [ORD_BANK_W-1:0]    main_bank,
  input  logic [ORD_ROW_AW-1:0]    main_row,
  input  logic [ORD_BANKS-1:0]     eng_we,
  input  logic [ORD_ROW_AW-1:0]    eng_row [ORD_BANKS],

  // Clear of stale entries in the swept row, asked for and done
  output logic                     wreq,
  output logic                     we,
  output logic [ORD_WAYS-1:0]      wmask,

  // Stash entries
  input  gob_ord_entry_t           stash_entry [STASH_ENTRIES],
  input  logic [STASH_ENTRIES-1:0] stash_reserved,
  output logic                     stash_clr,
  output logic [STASH_W-1:0]       stash_idx,

  // Epoch of one book at a time, and the end of each pass over every row and the stash
  output logic [BOOK_W-1:0]        sweep_book,
  input  logic [EPOCH_W-1:0]       sweep_epoch,
  output logic                     pass_done
);

  typedef enum logic [2:0] {
    SW_READ,
    SW_WAIT,
    SW_DATA,
    SW_CHECK0,
    SW_CHECK1,
    SW_WRITE,
    SW_STASH
  } sweep_state_e;

  // Fields of an entry that decide whether it is stale
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [BOOK_W-1:0]  book;
  } sweep_tag_t;

  sweep_state_e          state_q;
  logic [ORD_BANK_W-1:0] bank_q;
  logic [ORD_ROW_AW-1:0] row_q;
  logic [STASH_W-1:0]    stash_idx_q;
  logic                  dirty_q;
  logic [ORD_WAYS-1:0]   stale_q;
  sweep_tag_t            row_tag [ORD_WAYS];
  sweep_tag_t            tag_q [ORD_WAYS];
  sweep_tag_t            stash_tag;
  logic                  row_hit;
  logic                  bank_free;
  logic                  last_row;
  logic                  last_bank;
  logic                  pass_done_q;
  logic                  stash_visit;

  // Writes to the swept row since its read
  assign row_hit = (main_valid && (main_bank == bank_q) && (main_row == row_q))
                || (eng_we[bank_q] && (eng_row[bank_q] == row_q));
  assign bank_free = !(main_valid && (main_bank == bank_q)) && !eng_we[bank_q];

  // Read the row when the engine leaves the port free
  assign re2    = enable && (state_q == SW_READ) && !eng_re2[bank_q];
  assign bank   = bank_q;
  assign raddr2 = row_q;

  // Look up the epoch of the entry under check
  assign stash_tag.valid = stash_entry[stash_idx_q].valid;
  assign stash_tag.epoch = stash_entry[stash_idx_q].epoch;
  assign stash_tag.book  = stash_entry[stash_idx_q].book[BOOK_W-1:0];

  always_comb begin
    case (state_q)
      SW_CHECK0: sweep_book = tag_q[0].book;
      SW_CHECK1: sweep_book = tag_q[1].book;
      SW_STASH:  sweep_book = stash_tag.book;
      SW_READ, SW_WAIT, SW_DATA, SW_WRITE: sweep_book = '0;
      default:   sweep_book = '0;
    endcase
  end

  // Clear stale entries, lowest priority on the bank write port
  // The bank port takes the request below the main slot and the engine. A request that meets
  // a main slot that is then rejected writes without being counted, and repeats the same clear.
  assign wreq  = (state_q == SW_WRITE) && !dirty_q;
  assign we    = wreq && bank_free;
  assign wmask = stale_q;

  // A stash entry in motion belongs to the engine and is left alone
  assign stash_visit = state_q == SW_STASH;
  assign stash_clr   = stash_visit && stash_tag.valid && !stash_reserved[stash_idx_q]
                  && (stash_tag.epoch != sweep_epoch);
  assign stash_idx = stash_idx_q;

  assign last_row  = row_q == ORD_ROW_AW'(ORD_ROWS - 1);
  assign last_bank = bank_q == ORD_BANK_W'(ORD_BANKS - 1);

  // Step through the rows of every bank, one stash entry after each row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= SW_READ;
      bank_q      <= '0;
      row_q       <= '0;
      stash_idx_q <= '0;
      dirty_q     <= 1'b0;
      stale_q     <= '0;
      pass_done_q <= 1'b0;
    end else begin
      dirty_q     <= dirty_q || row_hit;
      pass_done_q <= stash_visit && last_row && last_bank;
      case (state_q)
        SW_READ: begin
          if (re2 && gnt2) begin
            state_q <= SW_WAIT;
            dirty_q <= row_hit;
          end
        end
        SW_WAIT: begin
          state_q <= SW_DATA;
        end
        SW_DATA: begin
          state_q <= SW_CHECK0;
        end
        SW_CHECK0: begin
          stale_q[0] <= tag_q[0].valid && (tag_q[0].epoch != sweep_epoch);
          state_q    <= SW_CHECK1;
        end
        SW_CHECK1: begin
          stale_q[1] <= tag_q[1].valid && (tag_q[1].epoch != sweep_epoch);
          if (stale_q[0] || (tag_q[1].valid && (tag_q[1].epoch != sweep_epoch))) begin
            state_q <= SW_WRITE;
          end else begin
            state_q <= SW_STASH;
          end
        end
        SW_WRITE: begin
          // Read the row again when it changed, so a new entry is never cleared
          if (dirty_q) begin
            state_q <= SW_READ;
          end else if (bank_free) begin
            state_q <= SW_STASH;
          end
        end
        SW_STASH: begin
          stash_idx_q <= stash_idx_q + 1'b1;
          state_q     <= SW_READ;
          row_q       <= row_q + 1'b1;
          if (last_row) begin
            bank_q <= bank_q + 1'b1;
          end
        end
        default: begin
          state_q <= SW_READ;
        end
      endcase
    end
  end

  // The stash index steps once a row and the rows of a pass are a multiple of the stash, so
  // every stash entry is checked in every pass
  assign pass_done = pass_done_q;

  // Pick out the fields of the stale check
  always_comb begin
    for (int unsigned way = 0; way < ORD_WAYS; way++) begin
      // Only the fields of the stale check are kept from the entry
      /* verilator lint_off UNUSEDSIGNAL */
      gob_ord_entry_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      entry               = rdata2[bank_q][way*ORD_ENTRY_W+:ORD_ENTRY_W];
      row_tag[way].valid  = entry.valid;
      row_tag[way].epoch  = entry.epoch;
      row_tag[way].book   = entry.book[BOOK_W-1:0];
    end
  end

  // Capture the row in the cycle its read returns
  always_ff @(posedge clk) begin
    if (state_q == SW_DATA) begin
      for (int unsigned way = 0; way < ORD_WAYS; way++) begin
        tag_q[way] <= row_tag[way];
      end
    end
  end

endmodule
