// Output stage and the properties of its records, for the prover
module tme_fv_record
  import tme_pkg::*;
#(
    parameter int unsigned LanePus = 5,
    parameter int unsigned Overhead = 8,
    parameter int unsigned FieldBlocks = 4,
    parameter bit CheckRecord = 1'b1,
    parameter bit CheckProgress = 1'b1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input job_t       job_i,
    input logic       job_start_i,
    input logic       abort_i,
    input logic       tok_valid_i,
    input ctu_token_t tok_i,
    input logic       mark_valid_i,
    input rec_rsp_t   rec_rsp_i,
    input logic       aw_ready_i,
    input logic       w_ready_i
);

  logic tok_ready;
  rec_req_t rec_req;
  logic job_end;
  logic idle;
  logic mark_room;
  logic in_job_q;
  logic take;
  logic stop;
  logic mark_ready;
  logic release_ctu;
  logic write_held;
  job_t job;

  tme_fv_record_dut #(
      .LanePus(LanePus)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job_i),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .tok_valid_i (tok_valid_i),
      .tok_ready_o (tok_ready),
      .tok_i       (tok_i),
      .mark_valid_i(mark_valid_i),
      .rec_req_o   (rec_req),
      .rec_rsp_i   (rec_rsp_i),
      .aw_ready_i  (aw_ready_i),
      .w_ready_i   (w_ready_i),
      .job_end_o   (job_end),
      .idle_o      (idle),
      .mark_room_o (mark_room),
      .take_o      (take),
      .stop_o      (stop),
      .mark_ready_o(mark_ready),
      .release_o   (release_ctu),
      .write_held_o(write_held),
      .job_o       (job)
  );

  if (CheckRecord) begin : g_record
    tme_fv_record_check #(
        .RecordBeats(3 + LanePus)
    ) u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .job_start_i(job_start_i),
        .abort_i    (abort_i),
        .tok_valid_i(tok_valid_i),
        .tok_ready_i(tok_ready),
        .tok_i      (tok_i),
        .tvalid_i   (rec_req.tvalid),
        .tready_i   (rec_rsp_i.tready),
        .tlast_i    (rec_req.tlast),
        .tdata_i    (rec_req.tdata),
        .job_end_i  (job_end)
    );
  end

  if (CheckProgress) begin : g_progress
    tme_fv_progress_check #(
        .Bound(16 + 3 + LanePus + Overhead)
    ) u_progress (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .take_i      (take),
        .stop_i      (stop || job_start_i),
        .mark_ready_i(mark_ready),
        .flowing_i   (rec_rsp_i.tready && aw_ready_i && w_ready_i && !write_held),
        .release_i   (release_ctu)
    );
  end

  // A job with a lane starts on an idle stage, aborts come only inside it, marks find room and
  // every token lies inside the picture. FieldBlocks can shorten the field bursts of a CTU below
  // its record, as they are in both builds.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
    end else if (job_start_i) begin
      in_job_q <= !abort_i;
    end else if (abort_i || job_end) begin
      in_job_q <= 1'b0;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      if (job_start_i) assume (idle && !in_job_q && !abort_i && job_i.num_refs != '0);
      if (abort_i) assume (in_job_q && !job_start_i);
      if (mark_valid_i) assume (mark_room);
      if (tok_valid_i) begin
        assume (BlockColCountBits'({tok_i.ctu_x, 2'b00}) < job.block_cols &&
                BlockRowCountBits'({tok_i.ctu_y, 2'b00}) < job.block_rows);
        assume (job.block_cols - BlockColCountBits'({tok_i.ctu_x, 2'b00}) <=
                BlockColCountBits'(FieldBlocks) &&
                job.block_rows - BlockRowCountBits'({tok_i.ctu_y, 2'b00}) <=
                BlockRowCountBits'(FieldBlocks));
      end
    end
  end

endmodule
