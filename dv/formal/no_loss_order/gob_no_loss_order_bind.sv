// Conflation checker binding

bind gob_conflate gob_no_loss_order_chk u_no_loss_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .view_valid    (view.valid),
    .view_side_mask(view.side_mask),
    .view_book     (view.book),
    .view_seq      (view.seq),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata)
);
