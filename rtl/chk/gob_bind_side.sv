// Side stage checker binding

bind gob_topn gob_side_chk #(
    .TOPN_LEVELS(TOPN_LEVELS)
) u_side_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .read_valid    (pipe.s[4].valid),
    .op            (op_s11),
    .side          (pipe.s[11].side),
    .row           (s11_op_row),
    .win_bucket    (win_bucket_s11),
    .tail_rank     (op_tail_rank_s11),
    .row_next      (s11_next),
    .tail_next     (s11_tail),
    .tail_rank_next(s11_tail_rank),
    .rank_bits     (bm.s11_rank_bits),
    .refill_req    (refill.req),
    .refill_gnt    (refill.gnt),
    .refill_rrow   (refill.rrow),
    .view_valid    (view.valid),
    .view_mask     (view.side_mask)
);
