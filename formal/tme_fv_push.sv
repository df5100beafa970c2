// Register block and the properties of a PUSH, for the prover
module tme_fv_push
  import tme_pkg::*;
#(
    localparam int unsigned CountBits = $clog2(QueueDepth + 1)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i
);

  apb_rsp_t apb_rsp;
  logic [CountBits-1:0] count;
  logic push;
  logic overflow;

  tme_fv_push_dut u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp),
      .count_o   (count),
      .push_o    (push),
      .overflow_o(overflow)
  );

  tme_fv_push_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel_i    (apb_req_i.psel),
      .penable_i (apb_req_i.penable),
      .pwrite_i  (apb_req_i.pwrite),
      .paddr_i   (apb_req_i.paddr[11:0]),
      .pready_i  (apb_rsp.pready),
      .pslverr_i (apb_rsp.pslverr),
      .count_i   (count),
      .push_i    (push),
      .overflow_i(overflow)
  );

endmodule
