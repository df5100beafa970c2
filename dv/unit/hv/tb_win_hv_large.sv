// Top of the fetch and H/V testbench, large build
module tb_win_hv_large;
  tb_win_hv #(.Large(1'b1)) tb ();
endmodule
