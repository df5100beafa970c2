// tme_regs of the small build with the queue count, push and overflow bit brought out
module tme_fv_push_dut
  import tme_pkg::*;
#(
    localparam int unsigned CountBits = $clog2(QueueDepth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  apb_req_t             apb_req_i,
    output apb_rsp_t             apb_rsp_o,
    output logic [CountBits-1:0] count_o,
    output logic                 push_o,
    output logic                 overflow_o
);

  // The other inputs are left open, so the prover drives them freely
  tme_regs #(
      .Cfg(TmeCfgSmall)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o)
  );

  assign count_o = u_regs.queue_count;
  assign push_o = u_regs.queue_push;
  assign overflow_o = u_regs.int_status[4];

endmodule
