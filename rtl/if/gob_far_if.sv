// Far-level access from the level path

interface gob_far_if;
  import gob_pkg::*;

  // S7: lookup of the slot's level in the far store
  logic                req;
  logic                side;
  logic [BOOK_W-1:0]   book;
  logic [OFFSET_W-1:0] offset;

  // S10: far level, zero when absent
  logic                hit;
  gob_level_t          far_level;

  // S11: write-back of the new value, zero removes
  logic                wr;
  gob_level_t          new_level;
  logic                full;

  modport level (
    output req,
    output side,
    output book,
    output offset,
    input  hit,
    input  far_level,
    output wr,
    output new_level,
    input  full
  );

  modport far (
    input  req,
    input  side,
    input  book,
    input  offset,
    output hit,
    output far_level,
    input  wr,
    input  new_level,
    output full
  );
endinterface
