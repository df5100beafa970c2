// Refinement unit bench, large build
module tb_fme_large;
  tb_fme #(.Large(1'b1)) u_bench ();
endmodule
