// Book resolve at S3 and price offset at S5

interface gob_book_if;
  import gob_pkg::*;

  // S3: directory result for the slot in s[3]
  logic                               tracked;
  logic [     BOOK_W-1:0]             book;
  logic                               gap;

  // S3: the book of every directory lane and the lane picked, or the book when none is picked,
  // for lookups made ahead of the lane select
  logic [DIR_PER_ROW-1:0][BOOK_W-1:0] lane_book;
  logic [DIR_PER_ROW-1:0]             lane_pick;
  logic [     BOOK_W-1:0]             other_book;

  // S5: price of the slot in s[5] against its book's base
  logic [   OFFSET_W-1:0]             offset;
  logic                               price_ok;
  logic [    PRICE_W-1:0]             base;

  modport ingress(
      output tracked,
      output book,
      output gap,
      output lane_book,
      output lane_pick,
      output other_book,
      output offset,
      output price_ok,
      output base
  );

  modport reader(
      input tracked,
      input book,
      input gap,
      input lane_book,
      input lane_pick,
      input other_book,
      input offset,
      input price_ok,
      input base
  );
endinterface
