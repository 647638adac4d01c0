// Order resolve with its S6 register

module gob_ordtab_resolve_s6_eqy
  import gob_pkg::*;
  import gob_ordtab_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot pipeline, with S6 taken from the register inside
    input gob_slot_t       stage      [1:STAGES],
    input logic      [3:0] ord_fwd_sel,
    input logic      [2:0] lvl_fwd_sel,
    input logic      [2:0] side_older,

    // Book resolve
    input logic                tracked,
    input logic [  BOOK_W-1:0] book,
    input logic                gap,
    input logic [OFFSET_W-1:0] offset,
    input logic                price_ok,
    input logic [ PRICE_W-1:0] base,

    // Lookup, victim, stash and logs
    input gob_ord_loc_t                       look_loc,
    input gob_ord_entry_t                     look_entry,
    input logic              [ ORD_SLOTS-1:0] look_free,
    input logic              [ORD_ROW_AW-1:0] look_rows     [ORD_BANKS],
    input logic              [ORD_SLOT_W-1:0] victim_slot,
    input gob_ord_entry_t                     victim_entry,
    input logic              [           2:0] younger_valid,
    input logic              [ORDER_ID_W-1:0] younger_id    [        3],
    input logic                               stash_free_any,
    input logic              [   STASH_W-1:0] stash_free_idx,
    input logic              [   ENG_LOG-1:0] eng_log_valid,
    input gob_ord_slot_loc_t                  eng_log_loc   [  ENG_LOG],
    input gob_sweep_rec_t                     sweep_log     [SWEEP_LOG],

    // Table write
    output logic                            ram_we,
    output logic           [ORD_BANK_W-1:0] ram_bank,
    output logic           [ORD_ROW_AW-1:0] ram_row,
    output logic                            ram_way,
    output gob_ord_entry_t                  ram_entry,
    output logic                            stash_we,
    output logic           [   STASH_W-1:0] stash_idx,
    output gob_ord_entry_t                  stash_entry,
    output logic                            kick,
    output logic                            intent_valid,
    output logic           [ORD_BANK_W-1:0] intent_bank,
    output logic           [ORD_ROW_AW-1:0] intent_row,
    output logic                            intent_kick,

    // Order outcome
    output gob_exc_e                exc,
    output logic                    ord_hit,
    output logic                    repl_ok,
    output logic                    lvl_valid,
    output logic                    side,
    output logic     [OFFSET_W-1:0] lvl_offset,
    output logic                    lvl_add,
    output logic     [   QTY_W-1:0] lvl_qty,
    output logic                    lvl_cnt
);

  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_ord_if ord_bus ();

  gob_slot_t stage6_q;

  // Register the S5 slot with its outcome, as the pipeline does
  always_ff @(posedge clk) begin
    stage6_q           <= stage[5];
    stage6_q.exc       <= ord_bus.exc;
    stage6_q.ord_hit   <= ord_bus.ord_hit;
    stage6_q.ord_loc   <= ord_bus.ord_loc;
    stage6_q.repl_ok   <= ord_bus.repl_ok;
    stage6_q.lvl_valid <= ord_bus.lvl_valid;
    stage6_q.side      <= ord_bus.side;
    stage6_q.offset    <= ord_bus.offset;
    stage6_q.lvl_add   <= ord_bus.lvl_add;
    stage6_q.lvl_qty   <= ord_bus.lvl_qty;
    stage6_q.lvl_cnt   <= ord_bus.lvl_cnt;
    if (!rst_n) begin
      stage6_q.valid <= 1'b0;
    end
  end

  // Drive the interfaces from the ports and the S6 register
  always_comb begin
    for (int unsigned k = 1; k <= STAGES; k++) begin
      pipe.s[k] = (k == 6) ? stage6_q : stage[k];
    end
  end

  assign pipe.ord_fwd_sel  = ord_fwd_sel;
  assign pipe.lvl_fwd_sel  = lvl_fwd_sel;
  assign pipe.side_older   = side_older;

  assign book_bus.tracked  = tracked;
  assign book_bus.book     = book;
  assign book_bus.gap      = gap;
  assign book_bus.offset   = offset;
  assign book_bus.price_ok = price_ok;
  assign book_bus.base     = base;

  assign exc               = ord_bus.exc;
  assign ord_hit           = ord_bus.ord_hit;
  assign repl_ok           = ord_bus.repl_ok;
  assign lvl_valid         = ord_bus.lvl_valid;
  assign side              = ord_bus.side;
  assign lvl_offset        = ord_bus.offset;
  assign lvl_add           = ord_bus.lvl_add;
  assign lvl_qty           = ord_bus.lvl_qty;
  assign lvl_cnt           = ord_bus.lvl_cnt;

  gob_ordtab_resolve u_resolve (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe          (pipe),
      .book          (book_bus),
      .look_loc      (look_loc),
      .look_entry    (look_entry),
      .look_free     (look_free),
      .look_rows     (look_rows),
      .victim_slot   (victim_slot),
      .victim_entry  (victim_entry),
      .younger_valid (younger_valid),
      .younger_id    (younger_id),
      .stash_free_any(stash_free_any),
      .stash_free_idx(stash_free_idx),
      .eng_log_valid (eng_log_valid),
      .eng_log_loc   (eng_log_loc),
      .sweep_log     (sweep_log),
      .ram_we        (ram_we),
      .ram_bank      (ram_bank),
      .ram_row       (ram_row),
      .ram_way       (ram_way),
      .ram_entry     (ram_entry),
      .stash_we      (stash_we),
      .stash_idx     (stash_idx),
      .stash_entry   (stash_entry),
      .kick          (kick),
      .intent_valid  (intent_valid),
      .intent_bank   (intent_bank),
      .intent_row    (intent_row),
      .intent_kick   (intent_kick),
      .ord           (ord_bus)
  );

endmodule
