// Side stage: bitmaps and top-N caches

module gob_side
  import gob_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
           gob_pipe_if.unit     pipe,
           gob_book_if.reader   book,
           gob_level_if.reader  level,
           gob_refill_if.topn   refill,
           gob_bookst_if.reader bookst,
           gob_view_if.topn     view,
           gob_win_if.side      win,
           gob_rc_if.side       rc,
           gob_stat_if.side     stat,
    output logic                init_done
);

  gob_bm_if bm ();

  logic bitmap_init_done;
  logic topn_init_done;

  assign init_done = bitmap_init_done && topn_init_done;

  // Occupancy bitmaps
  gob_bitmap u_bitmap (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe),
      .bm       (bm.bitmap),
      .init_done(bitmap_init_done)
  );

  // Top-N caches and views
  gob_topn #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) u_topn (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe),
      .book     (book),
      .level    (level),
      .refill   (refill),
      .bookst   (bookst),
      .view     (view),
      .win      (win),
      .rc       (rc),
      .stat     (stat),
      .bm       (bm.topn),
      .init_done(topn_init_done)
  );

endmodule
