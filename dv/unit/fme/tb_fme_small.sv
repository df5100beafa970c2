// Refinement unit bench, small build
module tb_fme_small;
  tb_fme #(.Large(1'b0)) u_bench ();
endmodule
