// Book epochs and states from the snapshot unit

interface gob_bookst_if;
  import gob_pkg::*;

  // S3: epoch of the book on the book interface
  logic       [          EPOCH_W-1:0]              epoch_s3;

  // S12: state of the book in s[12] after the slot's own effect
  gob_state_e                                      state_s12;
  logic                                            state_changed_s12;

  // S12: the book in s[12] publishes nothing (BUILDING, or a rebuild that lost an order)
  logic                                            quiet_s12;

  // Order-table sweeper lookups, combinational, and the end of each of its passes
  logic       [ORD_SWEEP_LOOKUPS-1:0][ BOOK_W-1:0] sweep_book;
  logic       [ORD_SWEEP_LOOKUPS-1:0][EPOCH_W-1:0] sweep_epoch;
  logic                                            sweep_pass;

  // Far-store sweeper lookups, combinational, and the end of each of its passes
  logic       [FAR_SWEEP_LOOKUPS-1:0][ BOOK_W-1:0] far_sweep_book;
  logic       [FAR_SWEEP_LOOKUPS-1:0][EPOCH_W-1:0] far_sweep_epoch;
  logic                                            far_sweep_pass;

  // Recentering engines' lookup, combinational, and a book that lost a level it evicted
  logic       [           BOOK_W-1:0]              rc_book;
  logic       [          EPOCH_W-1:0]              rc_epoch;
  logic                                            rc_stale;
  logic       [           BOOK_W-1:0]              rc_stale_book;

  // Park queues whose CLEAR must wait, because a view of its book is held for a far pull
  logic       [      PARK_QUEUES-1:0]              clear_hold;

  modport snap(
      output epoch_s3,
      output state_s12,
      output state_changed_s12,
      output quiet_s12,
      output sweep_epoch,
      input sweep_book,
      input sweep_pass,
      output far_sweep_epoch,
      input far_sweep_book,
      input far_sweep_pass,
      output rc_epoch,
      input rc_book,
      input rc_stale,
      input rc_stale_book,
      input clear_hold
  );

  modport ordtab(input epoch_s3, input sweep_epoch, output sweep_book, output sweep_pass);

  modport far(input far_sweep_epoch, output far_sweep_book, output far_sweep_pass);

  modport recenter(
      output rc_book,
      input rc_epoch,
      output rc_stale,
      output rc_stale_book,
      output clear_hold
  );

  modport csr(input rc_stale, input rc_stale_book);

  modport reader(input epoch_s3, input state_s12, input state_changed_s12, input quiet_s12);
endinterface
