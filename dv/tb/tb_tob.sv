// Top-of-book testbench

module tb_tob;

  tb #(.TOPN_LEVELS(1)) u_tb ();

endmodule
