// Refill row reads on the level store's second port

interface gob_refill_if;
  import gob_pkg::*;

  // S8: refill row request
  logic                  req;
  logic                  side;
  logic [    BOOK_W-1:0] book;
  logic [LVL_RROW_W-1:0] rrow;
  logic                  gnt;

  // S10: the row requested two cycles earlier
  logic [ LVL_ROW_W-1:0] data;

  modport topn(output req, output side, output book, output rrow, input gnt, input data);

  modport level(input req, input side, input book, input rrow, output gnt, output data);
endinterface
