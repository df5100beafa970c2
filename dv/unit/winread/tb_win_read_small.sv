// Top of the refinement read testbench, small build
module tb_win_read_small;
  tb_win_read #(.Large(1'b0)) tb ();
endmodule
