// Top of the SAD tree testbench, large build
module tb_sad_large;
  tb_sad #(.Large(1'b1)) tb ();
endmodule
