// Top of the H/V unit testbench, small build
module tb_hv_small;
  tb_hv #(.Large(1'b0)) tb ();
endmodule
