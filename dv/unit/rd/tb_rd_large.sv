// Top of the read engine testbench, large build
module tb_rd_large;
  tb_rd #(.Large(1'b1)) tb ();
endmodule
