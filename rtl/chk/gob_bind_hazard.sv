// Hazard checker binding

bind gob_hazard gob_hazard_chk u_hazard_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .evt_valid     (evt.valid),
    .evt_beat      (evt.evt),
    .replace_accept(evt.replace_accept),
    .accept_next   (evt.accept_next),
    .issue_valid   (pipe.s[1].valid),
    .issue_kind    (pipe.s[1].kind),
    .issue_evt     (pipe.s[1].evt),
    .older_valid   (pipe.s[2].valid),
    .older_kind    (pipe.s[2].kind),
    .older_evt     (pipe.s[2].evt),
    .ord_fwd_sel   (pipe.ord_fwd_sel),
    .lvl_fwd_sel   (pipe.lvl_fwd_sel),
    .side_older    (pipe.side_older),
    .stall_replace (stat.stall_replace)
);
