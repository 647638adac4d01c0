// Conflation checker binding

bind gob_conflate gob_conflate_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_conflate_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tlast     (m_axis_tlast),
    .change           (store_write != 2'b00),
    .merge_side       (merge_side),
    .sides_held       (sides_held),
    .queue_patch_side (queue_patch_side),
    .fetch_hit        (fetch_hit),
    .go_direct        (go_direct),
    .push             (push),
    .pop              (pop),
    .pop_sides        (pop_sides),
    .head_valid       (fifo_head_valid),
    .head_flags       (dirty_sides[pop_book]),
    .head_marked      (marked_valid && marked_book == pop_book),
    .marked_sides     (marked_sides),
    .fifo_empty       (fifo_empty),
    .fetch_valid      (fetch_valid),
    .queue_count      (queue_count),
    .fifo_stored      (16'(u_fifo.stored)),
    .fifo_read_pending(u_fifo.read_pending),
    .fifo_head_count  (u_fifo.head_count),
    .gap_set          (gap_set),
    .gap_pending      (gap_pending),
    .dequeue          (dequeue),
    .out_gap          (out_gap),
    .out_key          ({out_book, out_side}),
    .upd_sent         (stat.upd_sent)
);
