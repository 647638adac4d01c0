// Side stage checker binding

bind gob_topn gob_side_chk #(
    .TOPN_LEVELS(TOPN_LEVELS),
    .FAR_LEVELS (FAR_LEVELS)
) u_side_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .read_valid      (pipe.s[4].valid),
    .op              (op_s11),
    .side            (pipe.s[11].side),
    .offset          (pipe.s[11].offset),
    .in_far          (s11_in_far),
    .row             (s11_op_row),
    .row_live        (op_live_s11),
    .row_tail_kept   (op_tail_s11),
    .tail_pos        (op_tail_pos_s11),
    .row_next        (s11_next),
    .tail_next       (s11_tail),
    .tail_pos_next   (s11_tail_pos),
    .rank_bits       (bm.s11_rank_bits),
    .refill_req      (refill.req),
    .refill_gnt      (refill.gnt),
    .refill_rrow     (refill.rrow),
    .view_valid      (view.valid),
    .view_mask       (view.side_mask),
    .pull_wait       (rc.pull_wait),
    .pull_req        (rc.pull_req),
    .pull_side       (rc.pull_side),
    .pull_second_req (rc.pull_second_req),
    .pull_second_from(rc.pull_second_from),
    .hold            (hold_mask),
    .publish_op      (op_s12 || merge_s12),
    .publish_side    (side_s12),
    .publish_total   (row_built_s12.total),
    .kept_total      (kept_total_s12),
    .shown_used      ('{post_s12[0].used, post_s12[1].used})
);
