// Simulation model of the fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input logic [6:0] raddr_in,
    input logic rclk,
    output logic [63:0] rdata_out,
    input logic ren_in,
    input logic [6:0] waddr_in,
    input logic wclk,
    input logic [63:0] wdata_in,
    input logic wen_in,
    input logic [63:0] wmask_in
);

  tme_macro_rf_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .wr_clk_i (wclk),
      .wr_en_i  (wen_in),
      .wr_addr_i(waddr_in),
      .wr_data_i(wdata_in),
      .wr_mask_i(wmask_in),
      .rd_clk_i (rclk),
      .rd_en_i  (ren_in),
      .rd_addr_i(raddr_in),
      .rd_data_o(rdata_out)
  );

endmodule
