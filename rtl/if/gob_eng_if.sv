// Engine slot requests and grants

interface gob_eng_if;
  import gob_pkg::*;

  localparam int unsigned ENGINES = 4;

  // Request held until granted, grant marks the S1 slot
  logic [ENGINES-1:0] req;
  logic [BOOK_W-1:0]  book [ENGINES];
  logic [ENGINES-1:0] gnt;

  modport hazard (
    input  req,
    input  book,
    output gnt
  );

  modport engine (
    output req,
    output book,
    input  gnt
  );
endinterface
