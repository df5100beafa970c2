// Top of the output-stage testbench, small build
module tb_out_small;
  tb_out #(.Large(1'b0)) tb ();
endmodule
