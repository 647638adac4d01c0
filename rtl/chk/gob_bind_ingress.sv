// Ingress checker binding

bind gob_ingress gob_ingress_chk #(
    .PRICE_TICKS(FAR_LEVELS ? RANGE_TICKS : WIN_TICKS)
) u_ingress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done_all  (init_done_all),
    .init_done      (init_done),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .evt_valid      (evt.valid),
    .beat_accept    (evt.beat_accept),
    .replace_accept (evt.replace_accept),
    .clear_accept   (evt.clear_accept),
    .held_not_clear (evt.held_not_clear),
    .book_tracked   (book.tracked),
    .book_book      (book.book),
    .lane_book      (book.lane_book),
    .lane_pick      (book.lane_pick),
    .other_book     (book.other_book),
    .book_offset    (book.offset),
    .book_price_ok  (book.price_ok),
    .dir_re         (dir_re),
    .replay_s1      (pipe.s[1].valid && pipe.s[1].kind == SLOT_EVENT && pipe.s[1].replay),
    .replay_s3      (pipe.s[3].valid && pipe.s[3].kind == SLOT_EVENT && pipe.s[3].replay),
    .slot_tracked_s3(pipe.s[3].tracked),
    .slot_book_s3   (pipe.s[3].book),
    .dir_req        (cfg.dir_req),
    .dir_ack        (cfg.dir_ack),
    .dir_re2        (dir_re2),
    .dir_gnt2       (dir_gnt2),
    .base_req       (cfg.base_req),
    .base_ack       (cfg.base_ack),
    .base_re2       (base_re2),
    .base_gnt2      (base_gnt2)
);
