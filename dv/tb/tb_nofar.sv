// No-far testbench

module tb_nofar;

  tb #(.FAR_LEVELS(1'b0)) u_tb ();

endmodule
