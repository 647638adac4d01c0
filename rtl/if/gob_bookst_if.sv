// Book epochs and states from the snapshot unit

interface gob_bookst_if;
  import gob_pkg::*;

  // S3: epoch of the book on the book interface
  logic [EPOCH_W-1:0] epoch_s3;

  // S12: state of the book in s[12] after the slot's own effect
  gob_state_e         state_s12;
  logic               state_changed_s12;

  // Sweeper lookup, combinational
  logic [BOOK_W-1:0]  sweep_book;
  logic [EPOCH_W-1:0] sweep_epoch;

  modport snap (
    output epoch_s3,
    output state_s12,
    output state_changed_s12,
    output sweep_epoch,
    input  sweep_book
  );

  modport ordtab (
    input  epoch_s3,
    input  sweep_epoch,
    output sweep_book
  );

  modport reader (
    input  epoch_s3,
    input  state_s12,
    input  state_changed_s12
  );
endinterface
