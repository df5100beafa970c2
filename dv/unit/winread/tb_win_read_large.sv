// Top of the refinement read testbench, large build
module tb_win_read_large;
  tb_win_read #(.Large(1'b1)) tb ();
endmodule
