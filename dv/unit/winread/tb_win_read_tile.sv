// Top of the refinement read testbench, tile build
module tb_win_read_tile;
  tb_win_read #(
      .Large(1'b1),
      .Tile (1'b1)
  ) tb ();
endmodule
