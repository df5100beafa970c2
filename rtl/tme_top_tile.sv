// Tile build of the engine, the large build with rings sized for a tile-row change
module tme_top_tile (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  tme_pkg::apb_req_t    apb_req_i,
    output tme_pkg::apb_rsp_t    apb_rsp_o,
    output tme_pkg::axi256_req_t axi_req_o,
    input  tme_pkg::axi256_rsp_t axi_rsp_i,
    output tme_pkg::rec_req_t    rec_req_o,
    input  tme_pkg::rec_rsp_t    rec_rsp_i,
    output logic                 irq_o
);

  tme_top #(
      .Cfg      (tme_pkg::TmeCfgTile),
      .apb_req_t(tme_pkg::apb_req_t),
      .apb_rsp_t(tme_pkg::apb_rsp_t),
      .axi_req_t(tme_pkg::axi256_req_t),
      .axi_rsp_t(tme_pkg::axi256_rsp_t),
      .rec_req_t(tme_pkg::rec_req_t),
      .rec_rsp_t(tme_pkg::rec_rsp_t)
  ) u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .rec_req_o(rec_req_o),
      .rec_rsp_i(rec_rsp_i),
      .irq_o    (irq_o)
  );

endmodule
