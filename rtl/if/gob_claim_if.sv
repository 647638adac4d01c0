// Book claims for recentering and rebuild

interface gob_claim_if;
  import gob_pkg::*;

  // One claim per park queue
  logic [PARK_QUEUES-1:0] claim;
  logic [BOOK_W-1:0]      book [PARK_QUEUES];
  logic [PARK_QUEUES-1:0] bound;
  logic [PARK_QUEUES-1:0] quiet;
  logic [PARK_QUEUES-1:0] release_book;
  logic [PARK_QUEUES-1:0] drained;

  modport hazard (
    input  claim,
    input  book,
    output bound,
    output quiet,
    input  release_book,
    output drained
  );

  modport engine (
    output claim,
    output book,
    input  bound,
    input  quiet,
    output release_book,
    input  drained
  );
endinterface
