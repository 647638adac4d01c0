// Register access to book states

interface gob_bookctl_if;
  import gob_pkg::*;

  // Book state read and stale command, held until ack
  logic                     req;
  logic                     mark_stale;
  logic       [ BOOK_W-1:0] book;
  gob_state_e               state;
  logic       [EPOCH_W-1:0] epoch;
  logic                     rebuild_stale;
  logic                     ack;

  modport csr(
      output req,
      output mark_stale,
      output book,
      input state,
      input epoch,
      input rebuild_stale,
      input ack
  );

  modport snap(
      input req,
      input mark_stale,
      input book,
      output state,
      output epoch,
      output rebuild_stale,
      output ack
  );
endinterface
