// Book state checker binding

bind gob_snap gob_snap_chk u_snap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .act_s12          (act_s12),
    .clear_s12        (clear_s12),
    .live_s12         (live_s12),
    .apply_s12        (apply_s12),
    .before_s12       (before_s12_q),
    .state_s12        (bookst.state_s12),
    .state_changed_s12(bookst.state_changed_s12),
    .quiet_s12        (bookst.quiet_s12),
    .queue_s12        (pipe.s[12].park_queue),
    .release_queue    (clear.release_queue),
    .advance          (advance),
    .advance_book     (advance_book),
    .advance_changes  ({1'b0, changes_now_q[advance_book]} + {1'b0, changes_prev_q[advance_book]}),
    .eng_req          (eng.req[ENG_SNAP]),
    .eng_cmd          (eng.cmd[ENG_SNAP]),
    .eng_gnt          (eng.gnt[ENG_SNAP]),
    .ctl_req          (bookctl.req),
    .ctl_mark_stale   (bookctl.mark_stale),
    .ctl_state        (bookctl.state),
    .ctl_rebuild_stale(bookctl.rebuild_stale),
    .ctl_ack          (bookctl.ack)
);
