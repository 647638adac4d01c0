// Held view checker binding

bind gob_topn gob_side_view_chk #(
    .TOPN_LEVELS(TOPN_LEVELS)
) u_side_view_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .slot      (op_s12 || merge_s12),
    .side      (side_s12),
    .hold      (hold_mask),
    .shown_used(post_s12[side_s12].used),
    .row       (row_filled_s12),
    .tail_pos  (tail_pos_filled_s12),
    .rank_bits (bm.s12_rank_bits)
);
