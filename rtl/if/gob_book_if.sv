// Book resolve at S3 and price offset at S5

interface gob_book_if;
  import gob_pkg::*;

  // S3: directory result for the slot in s[3]
  logic                tracked;
  logic [  BOOK_W-1:0] book;
  logic                gap;

  // S5: price of the slot in s[5] against its book's base
  logic [OFFSET_W-1:0] offset;
  logic                price_ok;
  logic [ PRICE_W-1:0] base;

  modport ingress(
      output tracked,
      output book,
      output gap,
      output offset,
      output price_ok,
      output base
  );

  modport reader(input tracked, input book, input gap, input offset, input price_ok, input base);
endinterface
