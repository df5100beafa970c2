// Top of the read engine testbench, small build
module tb_rd_small;
  tb_rd #(.Large(1'b0)) tb ();
endmodule
