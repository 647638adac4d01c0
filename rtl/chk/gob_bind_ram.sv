// RAM wrapper checker binding

bind gob_ram_1r1w gob_ram_1r1w_chk #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .LANES   (LANES),
    .READ2   (READ2),
    .SUBBANKS(SUBBANKS)
) u_ram_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .re    (re),
    .raddr (raddr),
    .re2   (re2),
    .raddr2(raddr2),
    .gnt2  (gnt2),
    .we    (we),
    .waddr (waddr),
    .wmask (wmask)
);
