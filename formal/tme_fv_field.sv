// Motion-field writer and its properties, for the prover
module tme_fv_field
  import tme_pkg::*;
#(
    parameter  bit          Large     = 1'b0,
    parameter  int unsigned AddrWidth = 12,
    localparam int unsigned DataBits  = Large ? TmeCfgLarge.AxiDataBits : TmeCfgSmall.AxiDataBits
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start_i,
    input logic                   stop_i,
    input logic [AxiAddrBits-1:0] addr_i,
    input logic [AxiAddrBits-1:0] stride_i,
    input logic [            2:0] rows_i,
    input logic [            2:0] entries_i,
    input logic                   aw_ready_i,
    input logic                   w_ready_i,
    input logic [            1:0] b_resp_i,
    input logic                   b_valid_i
);

  logic [AxiAddrBits-1:0] addr;
  logic [AxiAddrBits-1:0] stride;
  axi_ax_t aw;
  logic aw_valid;
  logic [DataBits/8-1:0] w_strb;
  logic w_last;
  logic w_valid;
  logic b_ready;
  logic [5:0] outstanding;
  logic idle;

  // The checker sees the addresses that reach the writer
  assign addr   = AxiAddrBits'(addr_i[AddrWidth-1:0]);
  assign stride = AxiAddrBits'(stride_i[AddrWidth-1:0]);

  tme_fv_field_dut #(
      .Large    (Large),
      .AddrWidth(AddrWidth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .stop_i       (stop_i),
      .addr_i       (addr_i),
      .stride_i     (stride_i),
      .rows_i       (rows_i),
      .entries_i    (entries_i),
      .aw_o         (aw),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready_i),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last),
      .w_valid_o    (w_valid),
      .w_ready_i    (w_ready_i),
      .b_resp_i     (b_resp_i),
      .b_valid_i    (b_valid_i),
      .b_ready_o    (b_ready),
      .outstanding_o(outstanding),
      .idle_o       (idle)
  );

  tme_fv_field_check #(
      .DataBits(DataBits)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .stop_i       (stop_i),
      .addr_i       (addr),
      .stride_i     (stride),
      .rows_i       (rows_i),
      .entries_i    (entries_i),
      .aw_i         (aw),
      .aw_valid_i   (aw_valid),
      .aw_ready_i   (aw_ready_i),
      .w_strb_i     (w_strb),
      .w_last_i     (w_last),
      .w_valid_i    (w_valid),
      .w_ready_i    (w_ready_i),
      .b_valid_i    (b_valid_i),
      .b_ready_i    (b_ready),
      .outstanding_i(outstanding),
      .idle_i       (idle)
  );

endmodule
