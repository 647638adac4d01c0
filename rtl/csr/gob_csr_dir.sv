// Directory writes under the one-locate rule

module gob_csr_dir
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          req,
    input  logic                          we,
    input  logic           [LOCATE_W-1:0] locate,
    input  gob_dir_entry_t                wdata,
    output logic                          ack,
    output logic                          refused,
    output gob_dir_entry_t                rdata,

    output logic           dir_req,
    output logic           dir_we,
    input  gob_dir_entry_t dir_rdata,
    input  logic           dir_ack,

    output logic              stale_req,
    output logic [BOOK_W-1:0] stale_book,
    input  logic              stale_ack,

    output logic init_done
);

  // Last locate of each book, and whether the directory maps it now
  typedef struct packed {
    logic                mapped;
    logic                known;
    logic [LOCATE_W-1:0] locate;
  } gob_book_locate_t;

  localparam int unsigned ENTRY_W = $bits(gob_book_locate_t);

  typedef enum logic [3:0] {
    D_IDLE,
    D_READ,
    D_OLD,
    D_LOOK,
    D_LOOK_WAIT,
    D_DECIDE,
    D_STALE,
    D_WRITE,
    D_UNMAP,
    D_MAP,
    D_ACK
  } gob_dir_state_e;

  gob_dir_state_e                 state_q;
  logic                           dir_req_q;
  logic                           stale_req_q;
  logic                           refused_q;
  gob_dir_entry_t                 old_q;
  gob_dir_entry_t                 rdata_q;

  logic                           init_q;
  logic             [ BOOK_W-1:0] init_row_q;

  logic                           table_re;
  logic             [ENTRY_W-1:0] table_rdata;
  gob_book_locate_t               table_entry;
  logic                           table_we;
  logic             [ BOOK_W-1:0] table_waddr;
  gob_book_locate_t               table_wdata;
  logic                           unmap_old;
  (* unused *)logic                           unused_gnt2;
  (* unused *)logic             [ENTRY_W-1:0] unused_rdata2;

  // Decide on the entry read for the new book
  assign table_entry = gob_book_locate_t'(table_rdata);
  assign unmap_old   = old_q.valid && !(wdata.valid && old_q.book == wdata.book);

  // Step through the old entry, the book's locate, the mark, the directory and the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= D_IDLE;
      dir_req_q   <= 1'b0;
      stale_req_q <= 1'b0;
      refused_q   <= 1'b0;
      old_q       <= '0;
      rdata_q     <= '0;
    end else begin
      case (state_q)
        D_IDLE: begin
          refused_q <= 1'b0;
          if (req && !init_q) begin
            dir_req_q <= 1'b1;
            state_q   <= we ? D_OLD : D_READ;
          end
        end
        D_READ: begin
          if (dir_ack) begin
            dir_req_q <= 1'b0;
            rdata_q   <= dir_rdata;
            state_q   <= D_ACK;
          end
        end
        D_OLD: begin
          if (dir_ack) begin
            dir_req_q <= 1'b0;
            old_q     <= dir_rdata;
            state_q   <= wdata.valid ? D_LOOK : D_WRITE;
          end
        end
        D_LOOK:      state_q <= D_LOOK_WAIT;
        D_LOOK_WAIT: state_q <= D_DECIDE;
        D_DECIDE: begin
          if (table_entry.mapped && table_entry.locate != locate) begin
            refused_q <= 1'b1;
            state_q   <= D_ACK;
          end else if (table_entry.known && table_entry.locate != locate) begin
            stale_req_q <= 1'b1;
            state_q     <= D_STALE;
          end else begin
            state_q <= D_WRITE;
          end
        end
        D_STALE: begin
          if (stale_ack) begin
            stale_req_q <= 1'b0;
            state_q     <= D_WRITE;
          end
        end
        D_WRITE: begin
          if (dir_req_q && dir_ack) begin
            dir_req_q <= 1'b0;
            state_q   <= D_UNMAP;
          end else begin
            dir_req_q <= 1'b1;
          end
        end
        D_UNMAP:     state_q <= D_MAP;
        D_MAP:       state_q <= D_ACK;
        D_ACK:       state_q <= D_IDLE;
        default:     state_q <= D_IDLE;
      endcase
    end
  end

  // Read, then write the directory entry
  assign dir_req    = dir_req_q;
  assign dir_we     = state_q == D_WRITE;

  assign stale_req  = stale_req_q;
  assign stale_book = wdata.book[BOOK_W-1:0];

  assign ack        = state_q == D_ACK;
  assign refused    = refused_q;
  assign rdata      = rdata_q;

  // Walk the table to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == BOOK_W'(NUM_BOOKS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_q;

  // Update the book-to-locate table
  assign table_re  = state_q == D_LOOK;

  always_comb begin
    table_we    = 1'b0;
    table_waddr = wdata.book[BOOK_W-1:0];
    table_wdata = '{mapped: 1'b1, known: 1'b1, locate: locate};
    if (init_q) begin
      table_we    = 1'b1;
      table_waddr = init_row_q;
      table_wdata = '0;
    end else if (state_q == D_UNMAP) begin
      table_we    = unmap_old;
      table_waddr = old_q.book[BOOK_W-1:0];
      table_wdata = '{mapped: 1'b0, known: 1'b1, locate: locate};
    end else if (state_q == D_MAP) begin
      table_we = wdata.valid;
    end
  end

  gob_ram_1r1w #(
      .DEPTH   (NUM_BOOKS),
      .WIDTH   (ENTRY_W),
      .LANES   (1),
      .READ2   (1'b0),
      .SUBBANKS(1)
  ) u_table (
      .clk   (clk),
      .rst_n (rst_n),
      .re    (table_re),
      .raddr (wdata.book[BOOK_W-1:0]),
      .rdata (table_rdata),
      .re2   (1'b0),
      .raddr2('0),
      .gnt2  (unused_gnt2),
      .rdata2(unused_rdata2),
      .we    (table_we),
      .waddr (table_waddr),
      .wdata (table_wdata),
      .wmask (1'b1)
  );

endmodule
