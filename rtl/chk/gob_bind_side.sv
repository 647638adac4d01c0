// Side stage checker binding

bind gob_topn gob_side_chk #(
    .TOPN_LEVELS(TOPN_LEVELS)
) u_side_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .s5_valid   (pipe.s[5].valid),
    .op         (op_s11),
    .side       (pipe.s[11].side),
    .row_next   (s11_next),
    .tail_next  (s11_tail),
    .rank_bits  (bm.s11_rank_bits),
    .refill_req (refill.req),
    .refill_gnt (refill.gnt),
    .refill_rrow(refill.rrow),
    .view_valid (view.valid),
    .view_mask  (view.side_mask)
);
