// Top of the H/V testbench, tile build
module tb_hv_tile;
  tb_hv #(
      .Large(1'b1),
      .Tile (1'b1)
  ) tb ();
endmodule
