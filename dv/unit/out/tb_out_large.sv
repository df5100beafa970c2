// Top of the output-stage testbench, large build
module tb_out_large;
  tb_out #(.Large(1'b1)) tb ();
endmodule
