// Far sweeper checker binding

bind gob_far_sweep gob_far_sweep_chk u_far_sweep_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_back  (read_q[2]),
    .data_valid (data_valid),
    .finish     (finish),
    .push       (push),
    .bank       (bank_q),
    .row        (clear_row_q),
    .pass       (pass),
    .plan_valid (plan_valid),
    .plan_bank  (plan_bank),
    .plan_row   (plan_row),
    .claim_valid(claim_valid),
    .claim_bank (claim_bank),
    .claim_row  (claim_row),
    .s10_rd     (s10_rd),
    .s10_rows   (s10_rows)
);
