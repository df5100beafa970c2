// Top of the fetch and H/V testbench, tile build
module tb_win_hv_tile;
  tb_win_hv #(
      .Large(1'b1),
      .Tile (1'b1)
  ) tb ();
endmodule
