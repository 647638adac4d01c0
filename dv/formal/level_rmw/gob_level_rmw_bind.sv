// Level update checker binding

bind gob_level gob_level_rmw_chk u_level_rmw_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .slot_s6    (pipe.s[6]),
    .slot_s10   (pipe.s[10]),
    .slot_s11   (pipe.s[11]),
    .level_valid(level.valid),
    .old_level  (level.old_level),
    .new_level  (level.new_level),
    .overflow   (level.overflow)
);
