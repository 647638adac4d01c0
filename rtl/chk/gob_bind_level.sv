// Level checker binding

bind gob_level gob_level_chk u_level_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .read_op(read_op),
    .read_side(pipe.s[8].side),
    .read_addr(ram_raddr),
    .refill_req(refill.req),
    .refill_side(refill.side),
    .refill_addr(ram_raddr2),
    .refill_gnt(refill.gnt),
    .level_valid(level.valid),
    .new_level(level.new_level),
    .overflow(level.overflow),
    .far_levels(FAR_LEVELS),
    .far_rd(far.rd),
    .far_wr(far.wr),
    .far_full(level.far_full),
    .rd_level_s10(rd_level_s10),
    .rd_far_s10(rd_far_s10),
    .level_write(level_write),
    .eng_write(eng_write),
    .eng_read(eng_read),
    .eng_fill(eng_fill),
    .fill_gnt(ram_gnt2[pipe.s[8].eng.side]),
    .rmw_op(rmw_op),
    .lane_forward(rmw_op && take_lane && !take_written),
    .lane_level(written_s13_q),
    .change_kept (rmw_add == pipe.s[10].lvl_add && rmw_cnt == pipe.s[10].lvl_cnt
                  && rmw_operand == (pipe.s[10].lvl_add ? pipe.s[10].lvl_qty : ~pipe.s[10].lvl_qty))
);
