// Top of the SAD tree testbench, small build
module tb_sad_small;
  tb_sad #(.Large(1'b0)) tb ();
endmodule
