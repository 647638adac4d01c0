// Bitmap search checker binding

bind gob_bitmap gob_encoders_chk #(
    .NTH(S7_NEXT)
) u_encoders_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .rank_bits (u_rowfind.rank_bits),
    .from_valid(u_rowfind.from_valid),
    .from_rank (u_rowfind.from_rank),
    .found     (u_rowfind.found),
    .rank_row  (u_rowfind.rank_row)
);
