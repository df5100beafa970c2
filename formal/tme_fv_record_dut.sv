// tme_out of the small build with its lanes cut to LanePus PUs, so that a record is short, its
// job held from the start, and its idle and mark room brought out. The result ports and the write
// slave are left open for the prover.
module tme_fv_record_dut
  import tme_pkg::*;
#(
    parameter int unsigned LanePus = 5
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  job_t       job_i,
    input  logic       job_start_i,
    input  logic       abort_i,
    input  logic       tok_valid_i,
    output logic       tok_ready_o,
    input  ctu_token_t tok_i,
    input  logic       mark_valid_i,
    output rec_req_t   rec_req_o,
    input  rec_rsp_t   rec_rsp_i,
    input  logic       aw_ready_i,
    input  logic       w_ready_i,
    output logic       job_end_o,
    output logic       idle_o,
    output logic       mark_room_o,
    output logic       take_o,
    output logic       stop_o,
    output logic       mark_ready_o,
    output logic       release_o,
    output logic       write_held_o,
    output job_t       job_o
);

  function automatic tme_cfg_t reduced_cfg();
    tme_cfg_t cfg = TmeCfgSmall;
    cfg.PusPerLane = LanePus;
    cfg.RecordBeats = 3 + LanePus;
    return cfg;
  endfunction

  localparam tme_cfg_t Cfg = reduced_cfg();

  job_t job_q;
  job_t job;

  always_ff @(posedge clk_i) begin
    if (job_start_i) job_q <= job_i;
  end

  assign job = job_start_i ? job_i : job_q;
  assign job_o = job;

  tme_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .tok_valid_i (tok_valid_i),
      .tok_ready_o (tok_ready_o),
      .tok_i       (tok_i),
      .mark_valid_i(mark_valid_i),
      .rec_req_o   (rec_req_o),
      .rec_rsp_i   (rec_rsp_i),
      .aw_ready_i  (aw_ready_i),
      .w_ready_i   (w_ready_i),
      .job_end_o   (job_end_o),
      .idle_o      (idle_o)
  );

  assign mark_room_o = u_out.mark_in_ready;
  assign take_o = u_out.tok_take;
  assign stop_o = u_out.stop;
  assign mark_ready_o = u_out.mark_have_q || u_out.mark_out_valid;
  assign release_o = |u_out.res_release_o;
  assign write_held_o = u_out.outstanding == 6'd32;

endmodule
