// Order table internal types

package gob_ordtab_pkg;
  import gob_pkg::*;

  // Sub-banks of the second read port, the top row bits
  localparam int unsigned ORD_SUBBANKS = (ORD_ROWS >= 128) ? 64 :
                                         ((ORD_ROWS > 1) ? ORD_ROWS / 2 : 1);

  // Candidate slots of one key, bank-major
  localparam int unsigned ORD_SLOTS = ORD_BANKS * ORD_WAYS;
  localparam int unsigned ORD_SLOT_W = $clog2(ORD_SLOTS);
  localparam int unsigned MOTION_W = $clog2(MOTION_SLOTS);
  localparam int unsigned KICK_W = $clog2(MAX_KICKS + 1);
  localparam int unsigned ROW_W = ORD_WAYS * ORD_ENTRY_W;

  // Writes seen by the forwarding and claim checks
  localparam int unsigned WRITE_AGE = 4;

  // Engine writes and sweeper clears kept for the claim check, up to one per bank a cycle
  localparam int unsigned ENG_LOG = WRITE_AGE * ORD_BANKS;
  localparam int unsigned SWEEP_LOG = WRITE_AGE * ORD_BANKS;

  // Most kicks in one cycle, the main slot's included, so the count fits the counter's increment
  localparam int unsigned CYCLE_KICKS = 3;
  localparam int unsigned KICK_COUNT_W = 2;

  // Low order ID bits the engine compares with the keys in flight. A false match only delays
  // a move, and the short compare keeps the check off the write path.
  localparam int unsigned FLIGHT_KEY_W = 16;

  // One slot of a bank
  typedef struct packed {
    logic [ORD_BANK_W-1:0] bank;
    logic [ORD_ROW_AW-1:0] row;
    logic                  way;
  } gob_ord_slot_loc_t;

  // One clear of the sweeper
  typedef struct packed {
    logic                  valid;
    logic [ORD_BANK_W-1:0] bank;
    logic [ORD_ROW_AW-1:0] row;
    logic [ORD_WAYS-1:0]   ways;
  } gob_sweep_rec_t;

  // One write of an older slot
  typedef struct packed {
    logic           wrote;
    gob_ord_loc_t   loc;
    gob_ord_entry_t entry;
  } gob_ord_rec_t;

  // Locate and epoch of a book as last seen at S3
  typedef struct packed {
    logic [LOCATE_W-1:0] locate;
    logic [EPOCH_W-1:0]  epoch;
  } gob_book_key_t;

  // Book number as stored in an entry
  function automatic logic [8:0] book_field(input logic [BOOK_W-1:0] book);
    logic [8:0] field;
    field             = '0;
    field[BOOK_W-1:0] = book;
    return field;
  endfunction

  // Order events that look up the table
  function automatic logic is_order_event(input logic [3:0] etype);
    return (etype == EV_ADD) || (etype == EV_CANCEL) || (etype == EV_EXECUTE)
        || (etype == EV_DELETE) || (etype == EV_REPLACE);
  endfunction

endpackage
