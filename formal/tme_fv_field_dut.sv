// tme_out_field with narrow addresses and no entry data
module tme_fv_field_dut
  import tme_pkg::*;
#(
    parameter  bit          Large     = 1'b0,
    parameter  int unsigned AddrWidth = 12,
    localparam int unsigned DataBits  = Large ? TmeCfgLarge.AxiDataBits : TmeCfgSmall.AxiDataBits
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      stop_i,
    input  logic    [AxiAddrBits-1:0] addr_i,
    input  logic    [AxiAddrBits-1:0] stride_i,
    input  logic    [            2:0] rows_i,
    input  logic    [            2:0] entries_i,
    output axi_ax_t                   aw_o,
    output logic                      aw_valid_o,
    input  logic                      aw_ready_i,
    output logic    [ DataBits/8-1:0] w_strb_o,
    output logic                      w_last_o,
    output logic                      w_valid_o,
    input  logic                      w_ready_i,
    input  logic    [            1:0] b_resp_i,
    input  logic                      b_valid_i,
    output logic                      b_ready_o,
    output logic    [            5:0] outstanding_o,
    output logic                      idle_o
);

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;

  // Entry data is not followed by the proof
  logic [15:0][127:0] entry;
  logic [DataBits-1:0] w_data;
  logic b_done;
  logic wr_err;
  logic unused;

  assign entry  = '0;
  assign unused = ^{w_data, b_done, wr_err};

  tme_out_field #(
      .Cfg(Cfg)
  ) u_field (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .stop_i       (stop_i),
      .addr_i       (AxiAddrBits'(addr_i[AddrWidth-1:0])),
      .stride_i     (AxiAddrBits'(stride_i[AddrWidth-1:0])),
      .rows_i       (rows_i),
      .entries_i    (entries_i),
      .entry_i      (entry),
      .aw_o         (aw_o),
      .aw_valid_o   (aw_valid_o),
      .aw_ready_i   (aw_ready_i),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb_o),
      .w_last_o     (w_last_o),
      .w_valid_o    (w_valid_o),
      .w_ready_i    (w_ready_i),
      .b_resp_i     (b_resp_i),
      .b_valid_i    (b_valid_i),
      .b_ready_o    (b_ready_o),
      .b_done_o     (b_done),
      .outstanding_o(outstanding_o),
      .wr_err_o     (wr_err),
      .idle_o       (idle_o)
  );

endmodule
