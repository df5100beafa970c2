// tme_seq with its job held from the job start, as tme_regs holds it
module tme_fv_seq_dut
  import tme_pkg::*;
#(
    parameter bit Large = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  job_t                       job_i,
    input  program_t                   program_i,
    input  logic                       job_start_i,
    input  logic                       abort_i,
    input  logic                       fetch_valid_i,
    output logic                       fetch_ready_o,
    input  fetch_info_t                fetch_i,
    output logic                       start_valid_o,
    input  unit_start_t [NumUnits-1:0] start_i,
    input  logic                       start_ready_i,
    input  imv_t        [NumUnits-1:0] prior_i,
    input  logic                       track_valid_i,
    input  unit_e                      track_unit_i,
    output logic                       cmd_valid_o,
    input  logic                       cmd_ready_i,
    output arr_cmd_t                   cmd_o,
    output logic                       end_valid_o,
    input  logic                       end_ready_i,
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output job_t                       job_o
);

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;

  job_t job_q;
  job_t job;

  always_ff @(posedge clk_i) begin
    if (job_start_i) job_q <= job_i;
  end

  assign job = job_start_i ? job_i : job_q;
  assign job_o = job;

  ctu_token_t done_token;
  search_info_t done_info;

  tme_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .program_i    (program_i),
      .fetch_valid_i(fetch_valid_i),
      .fetch_ready_o(fetch_ready_o),
      .fetch_i      (fetch_i),
      .start_valid_o(start_valid_o),
      .start_i      (start_i),
      .start_ready_i(start_ready_i),
      .prior_i      (prior_i),
      .track_valid_i(track_valid_i),
      .track_unit_i (track_unit_i),
      .cmd_valid_o  (cmd_valid_o),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_o        (cmd_o),
      .end_valid_o  (end_valid_o),
      .end_ready_i  (end_ready_i),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .done_token_o (done_token),
      .done_o       (done_info)
  );

  logic unused_done;
  assign unused_done = ^{done_token, done_info};

endmodule
