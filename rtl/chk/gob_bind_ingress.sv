// Ingress checker binding

bind gob_ingress gob_ingress_chk u_ingress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done_all (init_done_all),
    .init_done     (init_done),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .evt_valid     (evt.valid),
    .replace_accept(evt.replace_accept),
    .book_tracked  (book.tracked),
    .book_offset   (book.offset),
    .book_price_ok (book.price_ok),
    .dir_req       (cfg.dir_req),
    .dir_ack       (cfg.dir_ack),
    .base_req      (cfg.base_req),
    .base_ack      (cfg.base_ack)
);
