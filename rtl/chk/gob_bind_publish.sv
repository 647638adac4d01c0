// Side publication checker binding

bind gob_topn gob_publish_chk u_publish_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .event_valid     (u_publish.slot_s12),
    .event_kind      (pipe.s[12].kind),
    .event_type      (pipe.s[12].evt.etype),
    .event_exc       (pipe.s[12].exc),
    .event_add_side  (pipe.s[12].evt.side),
    .event_order_side(pipe.s[12].side),
    .merge           (merge_s12),
    .book            (book_s12),
    .publish_pre     (u_publish.publish_pre),
    .publish         (u_publish.publish_mask),
    .merge_side      (side_s12),
    .merge_changed   (u_publish.changed),
    .merge_held      (u_publish.held_s12),
    .merge_owed      (owed_s12)
);
