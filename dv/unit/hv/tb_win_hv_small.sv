// Top of the fetch and H/V testbench, small build
module tb_win_hv_small;
  tb_win_hv #(.Large(1'b0)) tb ();
endmodule
