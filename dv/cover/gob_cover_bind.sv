// Cover point bindings

bind gob_top gob_cover_top u_cover_top (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .slot            (pipe.s),
    .lvl_fwd_sel     (pipe.lvl_fwd_sel),
    .book_tracked    (book_bus.tracked),
    .book_gap        (book_bus.gap),
    .book_base       (book_bus.base),
    .level_valid     (level_bus.valid),
    .level_new       (level_bus.new_level),
    .view_valid      (view_bus.valid),
    .view_side_mask  (view_bus.side_mask),
    .view_book       (view_bus.book),
    .view_side       (view_bus.view),
    .state_s12       (bookst_bus.state_s12),
    .upd_sent        (stat_bus.upd_sent),
    .upd_direct      (stat_bus.upd_direct),
    .stall_clear_wait(stat_bus.stall_clear_wait),
    .dir_req         (cfg_bus.dir_req),
    .dir_we          (cfg_bus.dir_we),
    .dir_ack         (cfg_bus.dir_ack),
    .dir_locate      (cfg_bus.dir_locate),
    .ctl_req         (bookctl_bus.req),
    .ctl_mark_stale  (bookctl_bus.mark_stale),
    .ctl_ack         (bookctl_bus.ack),
    .ctl_book        (bookctl_bus.book),
    .claim_gnt       (claim_bus.claim_gnt),
    .claim_queue     (claim_bus.claim_queue),
    .claim_release   (claim_bus.release_queue),
    .sweep_pass      (bookst_bus.sweep_pass)
);

bind gob_csr_excq gob_cover_excq u_cover_excq (
    .clk        (clk),
    .rst_n      (rst_n),
    .exc_s6     (exc_s6),
    .reason_s6  (pipe.s[6].exc),
    .etype_s6   (pipe.s[6].evt.etype),
    .late_s12   (late_s12),
    .late_reason(late_reason),
    .drop       (drop)
);

bind gob_csr_dir gob_cover_dir u_cover_dir (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .we     (we),
    .ack    (ack),
    .refused(refused)
);

bind gob_conflate gob_cover_conflate u_cover_conflate (
    .clk       (clk),
    .rst_n     (rst_n),
    .view_valid(view.valid),
    .view_book (view.book),
    .push      (push),
    .pop       (pop),
    .head_valid(fifo_head_valid),
    .head_book (pop_book)
);

bind gob_far gob_cover_far u_cover_far (
    .clk       (clk),
    .rst_n     (rst_n),
    .main_write(main_write),
    .main_read (s10_rd),
    .main_rows (s10_rows),
    .eng_write (claim)
);
