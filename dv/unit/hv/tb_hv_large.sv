// Top of the H/V unit testbench, large build
module tb_hv_large;
  tb_hv #(.Large(1'b1)) tb ();
endmodule
