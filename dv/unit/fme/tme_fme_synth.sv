// Synthesis wrapper of one refinement lane, with the build picked by a plain parameter
module tme_fme_synth
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter bit Large = 1'b1,
    localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned Bits = Cfg.SampleBits
) (
    input logic clk_i,
    input logic rst_ni,
    input job_t job_i,
    input logic job_start_i,
    input logic abort_i,

    input  logic         tok_valid_i,
    output logic         tok_ready_o,
    input  ctu_token_t   tok_i,
    input  search_info_t info_i,

    input logic  mark_valid_i,
    input mark_t mark_i,

    output logic       [PuIndexBits-1:0] up_addr_o,
    input  pu_result_t                   up_res_i,
    output logic                         up_release_o,

    output logic        [Slots-1:0]                          ref_next_en_o,
    output logic signed [Slots-1:0][         13:0]           ref_next_x_o,
    output logic signed [Slots-1:0][         13:0]           ref_next_y_o,
    output logic        [Slots-1:0]                          ref_rd_en_o,
    input  logic        [Slots-1:0]                          ref_rd_gnt_i,
    output logic signed [Slots-1:0][         13:0]           ref_rd_x_o,
    output logic signed [Slots-1:0][         13:0]           ref_rd_y_o,
    input  logic        [Slots-1:0][PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    output logic        [Slots-1:0]                          src_next_en_o,
    output logic        [Slots-1:0][          5:0]           src_next_y_o,
    output logic        [Slots-1:0]                          src_rd_en_o,
    input  logic        [Slots-1:0]                          src_rd_gnt_i,
    output logic        [Slots-1:0][          5:0]           src_rd_x_o,
    output logic        [Slots-1:0][          5:0]           src_rd_y_o,
    input  logic        [Slots-1:0][BlockSide-1:0][Bits-1:0] src_rd_data_i,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output ctu_token_t   out_tok_o,
    output search_info_t out_info_o,

    input  logic       [PuIndexBits-1:0] res_addr_i,
    output pu_result_t                   res_o,
    input  logic                         res_release_i,

    output logic                       bi_valid_o,
    input  logic                       bi_ready_i,
    output bi_block_t [     Slots-1:0] bi_o,
    output logic      [LambdaBits-1:0] bi_lambda_o,

    output logic [CtuRowBits-1:0] ctu_y_o,
    output logic                  src_buffer_o,

    output logic idle_o
);

  tme_fme #(
      .Cfg (Cfg),
      .Lane(0)
  ) u_fme (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .tok_valid_i  (tok_valid_i),
      .tok_ready_o  (tok_ready_o),
      .tok_i        (tok_i),
      .info_i       (info_i),
      .mark_valid_i (mark_valid_i),
      .mark_i       (mark_i),
      .up_addr_o    (up_addr_o),
      .up_res_i     (up_res_i),
      .up_release_o (up_release_o),
      .ref_next_en_o(ref_next_en_o),
      .ref_next_x_o (ref_next_x_o),
      .ref_next_y_o (ref_next_y_o),
      .ref_rd_en_o  (ref_rd_en_o),
      .ref_rd_gnt_i (ref_rd_gnt_i),
      .ref_rd_x_o   (ref_rd_x_o),
      .ref_rd_y_o   (ref_rd_y_o),
      .ref_rd_data_i(ref_rd_data_i),
      .src_next_en_o(src_next_en_o),
      .src_next_y_o (src_next_y_o),
      .src_rd_en_o  (src_rd_en_o),
      .src_rd_gnt_i (src_rd_gnt_i),
      .src_rd_x_o   (src_rd_x_o),
      .src_rd_y_o   (src_rd_y_o),
      .src_rd_data_i(src_rd_data_i),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_tok_o    (out_tok_o),
      .out_info_o   (out_info_o),
      .res_addr_i   (res_addr_i),
      .res_o        (res_o),
      .res_release_i(res_release_i),
      .bi_valid_o   (bi_valid_o),
      .bi_ready_i   (bi_ready_i),
      .bi_o         (bi_o),
      .bi_lambda_o  (bi_lambda_o),
      .ctu_y_o      (ctu_y_o),
      .src_buffer_o (src_buffer_o),
      .idle_o       (idle_o)
  );

endmodule
