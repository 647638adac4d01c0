// Book state checker binding

bind gob_snap gob_snap_chk u_snap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid_s12        (pipe.s[12].valid),
    .state_s12        (bookst.state_s12),
    .state_changed_s12(bookst.state_changed_s12),
    .ctl_req          (bookctl.req),
    .ctl_mark_stale   (bookctl.mark_stale),
    .ctl_state        (bookctl.state),
    .ctl_ack          (bookctl.ack)
);
