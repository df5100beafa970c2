// tme_rd of the small build with fewer bursts in flight and narrow request addresses and tags
module tme_fv_rd_dut
  import tme_pkg::*;
#(
    parameter int unsigned Outstanding = 4,
    parameter int unsigned AddrWidth = 14,
    parameter int unsigned TagWidth = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic     [RdStreams-1:0] req_valid_i,
    output logic     [RdStreams-1:0] req_ready_o,
    input  rd_req_t  [RdStreams-1:0] req_i,
    output logic     [RdStreams-1:0] beat_valid_o,
    output rd_beat_t                 beat_o,
    output axi_ax_t                  ar_o,
    output logic                     ar_valid_o,
    input  logic                     ar_ready_i,
    input  logic     [AxiIdBits-1:0] r_id_i,
    input  logic     [          1:0] r_resp_i,
    input  logic                     r_last_i,
    input  logic                     r_valid_i,
    output logic                     r_ready_o,
    input  logic                     drop_i,
    output logic                     idle_o
);

  function automatic tme_cfg_t reduced_cfg(int unsigned outstanding);
    tme_cfg_t cfg = TmeCfgSmall;
    cfg.RdOutstanding = outstanding;
    return cfg;
  endfunction

  localparam tme_cfg_t Cfg = reduced_cfg(Outstanding);

  // Read data is not followed by the proof
  logic [Cfg.AxiDataBits-1:0] r_data;
  rd_req_t [RdStreams-1:0] req;

  assign r_data = '0;

  // Upper address and tag bits are held at zero so that their flops drop out of the proof
  for (genvar s = 0; s < RdStreams; s++) begin : g_req
    assign req[s].addr  = AxiAddrBits'(req_i[s].addr[AddrWidth-1:0]);
    assign req[s].beats = req_i[s].beats;
    assign req[s].tag   = 16'(req_i[s].tag[TagWidth-1:0]);
  end

  tme_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready_o),
      .req_i       (req),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .ar_o        (ar_o),
      .ar_valid_o  (ar_valid_o),
      .ar_ready_i  (ar_ready_i),
      .r_id_i      (r_id_i),
      .r_data_i    (r_data),
      .r_resp_i    (r_resp_i),
      .r_last_i    (r_last_i),
      .r_valid_i   (r_valid_i),
      .r_ready_o   (r_ready_o),
      .drop_i      (drop_i),
      .idle_o      (idle_o)
  );

endmodule
