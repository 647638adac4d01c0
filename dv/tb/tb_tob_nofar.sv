// Top-of-book testbench without the far store

module tb_tob_nofar;

  tb #(
      .TOPN_LEVELS(1),
      .FAR_LEVELS (1'b0)
  ) u_tb ();

endmodule
