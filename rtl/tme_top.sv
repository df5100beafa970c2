// Tealby-ME top level
//
// The top joins the fetch stage (tme_rd, tme_win), one search lane per
// reference (tme_hv, tme_sad, tme_seq, tme_mvp) and the output stage (tme_out)
// through small token FIFOs, and merges the read and write channels into one
// AXI4 master. A fetched CTU is forked to every enabled lane and joined again
// when all of them have finished its search, so records keep raster order.
module tme_top
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type apb_req_t = tme_pkg::apb_req_t,
    parameter type apb_rsp_t = tme_pkg::apb_rsp_t,
    parameter type axi_req_t = tme_pkg::axi128_req_t,
    parameter type axi_rsp_t = tme_pkg::axi128_rsp_t,
    parameter type rec_req_t = tme_pkg::rec_req_t,
    parameter type rec_rsp_t = tme_pkg::rec_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output rec_req_t rec_req_o,
    input  rec_rsp_t rec_rsp_i,
    output logic     irq_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned DataBits = Cfg.AxiDataBits;
  localparam int unsigned Streams = 4;
  localparam int unsigned TokenDepth = 2;
  localparam int unsigned FmeSlots = Cfg.FmeRate / 64;
  localparam int unsigned Bits = Cfg.SampleBits;

  typedef struct packed {
    ctu_token_t               token;
    search_info_t [Lanes-1:0] info;
  } searched_t;

  // Job control
  job_t                                                                     job;
  program_t                                                                 job_program;
  logic                                                                     job_start;
  logic                                                                     abort;
  logic                                                                     busy;
  logic                                                                     job_end;
  logic                                                                     job_ended;
  logic                                                                     abort_done;
  logic                                                                     marked_record;
  logic                                                                     marked_accepted_q;
  logic                                                                     write_error;
  err_report_t                                                              write_report;
  logic                                                                     budget_record;
  logic                                                                     budget_accepted_q;
  logic                                                                     read_error;
  err_report_t                                                              read_report;
  logic         [               Lanes-1:0][            5:0]                 lambda_qp;
  logic         [               Lanes-1:0][ LambdaBits-1:0]                 lambda;

  // Fetch stage
  logic         [             Streams-1:0]                                  rd_req_valid;
  logic         [             Streams-1:0]                                  rd_req_ready;
  rd_req_t      [             Streams-1:0]                                  rd_req;
  logic         [             Streams-1:0]                                  rd_beat_valid;
  rd_beat_t                                                                 rd_beat;
  logic                                                                     rd_idle;
  logic                                                                     win_idle;
  hv_beat_t                                                                 hv_beat;
  logic         [               Lanes-1:0]                                  hv_beat_valid;
  logic                                                                     fetch_valid;
  logic                                                                     fetch_ready;
  fetch_info_t                                                              fetch;
  logic                                                                     mark_valid;
  mark_t                                                                    mark;
  logic                                                                     search_done;
  logic                                                                     window_done;
  logic                                                                     refine_done;

  // Fork of fetched CTUs to the lanes
  logic                                                                     fetch_q_valid;
  logic                                                                     fetch_q_ready;
  fetch_info_t                                                              fetch_q;
  logic         [               Lanes-1:0]                                  lane_enabled;
  logic         [               Lanes-1:0]                                  lane_fetch_valid;
  logic         [               Lanes-1:0]                                  lane_fetch_ready;

  // Search lanes
  logic         [               Lanes-1:0]                                  done_valid;
  logic         [               Lanes-1:0]                                  done_ready;
  search_info_t [               Lanes-1:0]                                  done_info;
  ctu_token_t   [               Lanes-1:0]                                  done_token;
  search_info_t [               Lanes-1:0]                                  mvp_info;
  logic         [               Lanes-1:0][PuIndexBits-1:0]                 res_addr;
  pu_result_t   [               Lanes-1:0]                                  res;
  logic         [               Lanes-1:0]                                  res_release;

  // Refinement
  logic         [               Lanes-1:0][PuIndexBits-1:0]                 up_addr;
  logic         [               Lanes-1:0]                                  up_release;
  logic         [               Lanes-1:0]                                  fme_tok_valid;
  logic         [               Lanes-1:0]                                  fme_tok_ready;
  logic         [               Lanes-1:0]                                  fme_out_valid;
  logic         [               Lanes-1:0]                                  fme_out_ready;
  ctu_token_t   [               Lanes-1:0]                                  fme_out_tok;
  search_info_t [               Lanes-1:0]                                  fme_out_info;
  logic         [               Lanes-1:0]                                  fme_idle;
  logic         [               Lanes-1:0][ CtuRowBits-1:0]                 fme_ctu_y;
  logic         [               Lanes-1:0]                                  fme_src_buffer;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_next_en;
  logic signed  [               Lanes-1:0][   FmeSlots-1:0][13:0]           fme_next_x;
  logic signed  [               Lanes-1:0][   FmeSlots-1:0][13:0]           fme_next_y;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_ref_en;
  logic signed  [               Lanes-1:0][   FmeSlots-1:0][13:0]           fme_ref_x;
  logic signed  [               Lanes-1:0][   FmeSlots-1:0][13:0]           fme_ref_y;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_ref_gnt;
  logic         [               Lanes-1:0][   FmeSlots-1:0][15:0][Bits-1:0] fme_ref_data;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_src_next_en;
  logic         [               Lanes-1:0][   FmeSlots-1:0][ 5:0]           fme_src_next_y;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_src_en;
  logic         [               Lanes-1:0][   FmeSlots-1:0][ 5:0]           fme_src_x;
  logic         [               Lanes-1:0][   FmeSlots-1:0][ 5:0]           fme_src_y;
  logic         [               Lanes-1:0][   FmeSlots-1:0]                 fme_src_gnt;
  logic         [               Lanes-1:0][   FmeSlots-1:0][ 7:0][Bits-1:0] fme_src_data;
  logic                                                                     refined_valid;
  logic                                                                     refined_ready;
  logic         [               Lanes-1:0]                                  bi_valid;
  logic         [               Lanes-1:0]                                  bi_ready;
  bi_block_t    [               Lanes-1:0][   FmeSlots-1:0]                 bi_blocks;
  logic         [               Lanes-1:0][ LambdaBits-1:0]                 bi_lambda;
  logic                                                                     bi_job;
  logic                                                                     bi_done_valid;
  logic                                                                     bi_done_ready;
  logic                                                                     bi_idle;
  searched_t                                                                refined;

  // Output stage
  logic                                                                     searched_valid;
  logic                                                                     searched_ready;
  searched_t                                                                searched;
  logic                                                                     out_valid;
  logic                                                                     out_ready;
  searched_t                                                                out_ctu;
  logic                                                                     out_idle;
  logic                                                                     out_tok_valid;
  logic                                                                     out_tok_ready;
  logic                                                                     line_valid;
  line_update_t                                                             line;
  logic                                                                     line_done;
  logic                                                                     record_done;
  logic                                                                     out_job_end;
  logic                                                                     out_end_on_resp;
  rec_req_t                                                                 rec_out;
  rec_rsp_t                                                                 rec_out_rsp;
  logic                                                                     rec_port_valid;
  logic         [         BiEntryBits-1:0]                                  bi_addr;
  bi_result_t                                                               bi_res;
  logic                                                                     bi_release;

  // Queue levels, unused but kept for debug
  logic         [$clog2(TokenDepth+1)-1:0]                                  fetch_count;
  logic         [$clog2(TokenDepth+1)-1:0]                                  searched_count;

  // Registers
  tme_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o),
      .job_o         (job),
      .job_start_o   (job_start),
      .abort_o       (abort),
      .busy_o        (busy),
      .program_o     (job_program),
      .lambda_qp_i   (lambda_qp),
      .lambda_o      (lambda),
      .job_end_i     (job_end),
      .job_ended_i   (job_ended),
      .abort_done_i  (abort_done),
      .marked_i      (marked_accepted_q),
      .budget_stop_i (budget_accepted_q),
      .rd_err_valid_i(read_error),
      .rd_err_i      (read_report),
      .wr_err_valid_i(write_error),
      .wr_err_i      (write_report)
  );

  // Read engine
  tme_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (rd_req_valid),
      .req_ready_o (rd_req_ready),
      .req_i       (rd_req),
      .beat_valid_o(rd_beat_valid),
      .beat_o      (rd_beat),
      .ar_o        (axi_req_o.ar),
      .ar_valid_o  (axi_req_o.ar_valid),
      .ar_ready_i  (axi_rsp_i.ar_ready),
      .r_id_i      (axi_rsp_i.r.id),
      .r_data_i    (axi_rsp_i.r.data[DataBits-1:0]),
      .r_resp_i    (axi_rsp_i.r.resp),
      .r_last_i    (axi_rsp_i.r.last),
      .r_valid_i   (axi_rsp_i.r_valid),
      .r_ready_o   (axi_req_o.r_ready),
      .err_valid_o (read_error),
      .err_o       (read_report),
      .drop_i      (abort),
      .idle_o      (rd_idle)
  );

  // Window, source and fetch control
  tme_win #(
      .Cfg(Cfg)
  ) u_win (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job),
      .job_start_i      (job_start),
      .abort_i          (abort),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_o          (fetch),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .hv_beat_valid_o  (hv_beat_valid),
      .hv_beat_o        (hv_beat),
      .search_done_i    (search_done),
      .refine_done_i    (refine_done),
      .window_done_i    (window_done),
      .fme_next_en_i    (fme_next_en),
      .fme_next_x_i     (fme_next_x),
      .fme_next_y_i     (fme_next_y),
      .fme_ref_en_i     (fme_ref_en),
      .fme_ref_x_i      (fme_ref_x),
      .fme_ref_y_i      (fme_ref_y),
      .fme_ctu_y_i      (fme_ctu_y),
      .fme_ref_gnt_o    (fme_ref_gnt),
      .fme_ref_data_o   (fme_ref_data),
      .fme_src_next_en_i(fme_src_next_en),
      .fme_src_next_y_i (fme_src_next_y),
      .fme_src_en_i     (fme_src_en),
      .fme_src_x_i      (fme_src_x),
      .fme_src_y_i      (fme_src_y),
      .fme_src_buffer_i (fme_src_buffer[0]),
      .fme_src_gnt_o    (fme_src_gnt),
      .fme_src_data_o   (fme_src_data),
      .idle_o           (win_idle)
  );

  tme_fifo #(
      .T    (fetch_info_t),
      .Depth(TokenDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort),
      .in_valid_i (fetch_valid),
      .in_ready_o (fetch_ready),
      .in_data_i  (fetch),
      .out_valid_o(fetch_q_valid),
      .out_ready_i(fetch_q_ready),
      .out_data_o (fetch_q),
      .count_o    (fetch_count)
  );

  // Fork to the enabled lanes
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_enabled[lane] = (lane < int'(job.num_refs));
    end
  end

  tme_fork #(
      .Lanes(Lanes)
  ) u_fetch_fork (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_start || abort),
      .enabled_i  (lane_enabled),
      .in_valid_i (fetch_q_valid),
      .in_ready_o (fetch_q_ready),
      .out_valid_o(lane_fetch_valid),
      .out_ready_i(lane_fetch_ready)
  );

  // Search lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    arr_cmd_t                                                           cmd;
    logic                                                               cmd_valid;
    logic                                                               cmd_ready;
    logic                                                               sad_valid;
    logic        [                  1:0]                                sad_pass;
    cand_tag_t                                                          sad_tag;
    logic        [       Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_ref;
    logic        [       Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_src;
    logic                                                               pu_valid;
    cand_tag_t                                                          pu_tag;
    logic        [Cfg.PusPerQuarter-1:0][RawSadBits-1:0]                pu_sad;
    logic                                                               start_valid;
    logic                                                               start_ready;
    unit_start_t [         NumUnits-1:0]                                start;
    imv_t        [         NumUnits-1:0]                                prior;
    logic                                                               track_valid;
    unit_e                                                              track_unit;
    logic                                                               end_valid;
    logic                                                               end_ready;
    pu_result_t                                                         up_res;

    tme_hv #(
        .Cfg (Cfg),
        .Lane(lane)
    ) u_hv (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job),
        .job_start_i (job_start),
        .abort_i     (abort),
        .beat_valid_i(hv_beat_valid[lane]),
        .beat_i      (hv_beat),
        .cmd_valid_i (cmd_valid),
        .cmd_ready_o (cmd_ready),
        .cmd_i       (cmd),
        .sad_valid_o (sad_valid),
        .sad_pass_o  (sad_pass),
        .sad_tag_o   (sad_tag),
        .sad_ref_o   (sad_ref),
        .sad_src_o   (sad_src)
    );

    tme_sad #(
        .Cfg(Cfg)
    ) u_sad (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .sad_valid_i(sad_valid),
        .sad_pass_i (sad_pass),
        .sad_tag_i  (sad_tag),
        .sad_ref_i  (sad_ref),
        .sad_src_i  (sad_src),
        .pu_valid_o (pu_valid),
        .pu_tag_o   (pu_tag),
        .pu_sad_o   (pu_sad)
    );

    tme_seq #(
        .Cfg(Cfg)
    ) u_seq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .job_i        (job),
        .job_start_i  (job_start),
        .abort_i      (abort),
        .program_i    (job_program),
        .fetch_valid_i(lane_fetch_valid[lane]),
        .fetch_ready_o(lane_fetch_ready[lane]),
        .fetch_i      (fetch_q),
        .start_valid_o(start_valid),
        .start_i      (start),
        .start_ready_i(start_ready),
        .prior_i      (prior),
        .track_valid_i(track_valid),
        .track_unit_i (track_unit),
        .end_valid_o  (end_valid),
        .end_ready_i  (end_ready),
        .cmd_valid_o  (cmd_valid),
        .cmd_ready_i  (cmd_ready),
        .cmd_o        (cmd),
        .done_valid_o (done_valid[lane]),
        .done_ready_i (done_ready[lane]),
        .done_token_o (done_token[lane]),
        .done_o       (done_info[lane])
    );

    tme_mvp #(
        .Cfg (Cfg),
        .Lane(lane)
    ) u_mvp (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .job_i        (job),
        .job_start_i  (job_start),
        .abort_i      (abort),
        .start_valid_i(start_valid),
        .fetch_i      (fetch_q),
        .start_o      (start),
        .start_ready_o(start_ready),
        .prior_o      (prior),
        .track_valid_o(track_valid),
        .track_unit_o (track_unit),
        .end_valid_i  (end_valid),
        .end_ready_o  (end_ready),
        .pu_valid_i   (pu_valid),
        .pu_tag_i     (pu_tag),
        .pu_sad_i     (pu_sad),
        .lambda_qp_o  (lambda_qp[lane]),
        .lambda_i     (lambda[lane]),
        .mark_valid_i (mark_valid),
        .mark_i       (mark),
        .line_valid_i (line_valid),
        .line_i       (line),
        .line_done_i  (line_done),
        .info_o       (mvp_info[lane]),
        .res_addr_i   (up_addr[lane]),
        .res_o        (up_res),
        .res_release_i(up_release[lane])
    );

    tme_fme #(
        .Cfg (Cfg),
        .Lane(lane)
    ) u_fme (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .job_i        (job),
        .job_start_i  (job_start),
        .abort_i      (abort),
        .tok_valid_i  (fme_tok_valid[lane]),
        .tok_ready_o  (fme_tok_ready[lane]),
        .tok_i        (out_ctu.token),
        .info_i       (out_ctu.info[lane]),
        .mark_valid_i (mark_valid),
        .mark_i       (mark),
        .up_addr_o    (up_addr[lane]),
        .up_res_i     (up_res),
        .up_release_o (up_release[lane]),
        .ref_next_en_o(fme_next_en[lane]),
        .ref_next_x_o (fme_next_x[lane]),
        .ref_next_y_o (fme_next_y[lane]),
        .ref_rd_en_o  (fme_ref_en[lane]),
        .ref_rd_gnt_i (fme_ref_gnt[lane]),
        .ref_rd_x_o   (fme_ref_x[lane]),
        .ref_rd_y_o   (fme_ref_y[lane]),
        .ref_rd_data_i(fme_ref_data[lane]),
        .src_next_en_o(fme_src_next_en[lane]),
        .src_next_y_o (fme_src_next_y[lane]),
        .src_rd_en_o  (fme_src_en[lane]),
        .src_rd_gnt_i (fme_src_gnt[lane]),
        .src_rd_x_o   (fme_src_x[lane]),
        .src_rd_y_o   (fme_src_y[lane]),
        .src_rd_data_i(fme_src_data[lane]),
        .out_valid_o  (fme_out_valid[lane]),
        .out_ready_i  (fme_out_ready[lane]),
        .out_tok_o    (fme_out_tok[lane]),
        .out_info_o   (fme_out_info[lane]),
        .res_addr_i   (res_addr[lane]),
        .res_o        (res[lane]),
        .res_release_i(res_release[lane]),
        .bi_valid_o   (bi_valid[lane]),
        .bi_ready_i   (bi_ready[lane]),
        .bi_o         (bi_blocks[lane]),
        .bi_lambda_o  (bi_lambda[lane]),
        .ctu_y_o      (fme_ctu_y[lane]),
        .src_buffer_o (fme_src_buffer[lane]),
        .idle_o       (fme_idle[lane])
    );
  end

  // Join of the lanes
  // A CTU leaves the search only once every enabled lane is done with it
  tme_join #(
      .Lanes(Lanes)
  ) u_search_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enabled_i  (lane_enabled),
      .in_valid_i (done_valid),
      .in_ready_o (done_ready),
      .out_valid_o(searched_valid),
      .out_ready_i(searched_ready)
  );

  always_comb begin
    searched.token = done_token[0];
    for (int lane = 0; lane < Lanes; lane++) begin
      searched.info[lane] = mvp_info[lane];
      searched.info[lane].budget_stop = done_info[lane].budget_stop;
      searched.info[lane].cycles = done_info[lane].cycles;
      if (!lane_enabled[lane]) searched.info[lane] = '0;
    end
  end

  assign search_done = searched_valid && searched_ready;

  tme_fifo #(
      .T    (searched_t),
      .Depth(TokenDepth)
  ) u_searched_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort),
      .in_valid_i (searched_valid),
      .in_ready_o (searched_ready),
      .in_data_i  (searched),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_ctu),
      .count_o    (searched_count)
  );

  // Fork of searched CTUs to the refinement of every enabled lane, and join of the refined ones
  tme_fork #(
      .Lanes(Lanes)
  ) u_refine_fork (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_start || abort),
      .enabled_i  (lane_enabled),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .out_valid_o(fme_tok_valid),
      .out_ready_i(fme_tok_ready)
  );

  tme_join #(
      .Lanes(Lanes)
  ) u_refine_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enabled_i  (lane_enabled),
      .in_valid_i (fme_out_valid),
      .in_ready_o (fme_out_ready),
      .out_valid_o(refined_valid),
      .out_ready_i(refined_ready)
  );

  always_comb begin
    refined.token = fme_out_tok[0];
    for (int lane = 0; lane < Lanes; lane++) begin
      refined.info[lane] = lane_enabled[lane] ? fme_out_info[lane] : '0;
    end
  end

  assign refine_done = refined_valid && refined_ready;

  // Bi-prediction of both lanes' final predictions, joined with the refined CTU before the
  // output stage
  assign bi_job = Cfg.Bi && job.bi;

  if (Cfg.Bi) begin : g_bi
    tme_bi #(
        .Cfg(Cfg)
    ) u_bi (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .job_i        (job),
        .job_start_i  (job_start),
        .abort_i      (abort),
        .valid_i      (bi_valid),
        .ready_o      (bi_ready),
        .block_i      (bi_blocks),
        .lambda_i     (bi_lambda),
        .res_addr_i   (bi_addr),
        .res_o        (bi_res),
        .res_release_i(bi_release),
        .done_valid_o (bi_done_valid),
        .done_ready_i (bi_done_ready),
        .idle_o       (bi_idle)
    );
  end else begin : g_no_bi
    logic unused_bi;
    assign unused_bi = ^{bi_valid, bi_blocks, bi_lambda, bi_addr, bi_release, bi_done_ready};
    assign bi_ready = '1;
    assign bi_res = '0;
    assign bi_done_valid = 1'b0;
    assign bi_idle = 1'b1;
  end

  tme_join #(
      .Lanes(2)
  ) u_bi_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enabled_i  ({bi_job, 1'b1}),
      .in_valid_i ({bi_done_valid, refined_valid}),
      .in_ready_o ({bi_done_ready, refined_ready}),
      .out_valid_o(out_tok_valid),
      .out_ready_i(out_tok_ready)
  );

  // Output stage
  tme_out #(
      .Cfg      (Cfg),
      .rec_req_t(rec_req_t),
      .rec_rsp_t(rec_rsp_t)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_i          (job),
      .job_start_i    (job_start),
      .abort_i        (abort),
      .tok_valid_i    (out_tok_valid),
      .tok_ready_o    (out_tok_ready),
      .tok_i          (refined.token),
      .info_i         (refined.info),
      .mark_valid_i   (mark_valid),
      .mark_i         (mark),
      .res_addr_o     (res_addr),
      .res_i          (res),
      .res_release_o  (res_release),
      .bi_addr_o      (bi_addr),
      .bi_res_i       (bi_res),
      .bi_release_o   (bi_release),
      .rec_req_o      (rec_out),
      .rec_rsp_i      (rec_out_rsp),
      .aw_o           (axi_req_o.aw),
      .aw_valid_o     (axi_req_o.aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_data_o       (axi_req_o.w.data[DataBits-1:0]),
      .w_strb_o       (axi_req_o.w.strb[DataBits/8-1:0]),
      .w_last_o       (axi_req_o.w.last),
      .w_valid_o      (axi_req_o.w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_resp_i       (axi_rsp_i.b.resp),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_ready_o      (axi_req_o.b_ready),
      .line_valid_o   (line_valid),
      .line_o         (line),
      .line_done_o    (line_done),
      .record_done_o  (record_done),
      .job_end_o      (out_job_end),
      .end_on_resp_o  (out_end_on_resp),
      .marked_o       (marked_record),
      .wr_err_o       (write_error),
      .wr_err_report_o(write_report),
      .budget_stop_o  (budget_record),
      .idle_o         (out_idle)
  );

  assign window_done = record_done;

  // Record port
  // TREADY reaches us late in the cycle, so a skid buffer takes it into registers and drives
  // TVALID and TDATA from registers. The one exception is the job end at the ports below, which
  // the register block's abort decision takes in the same cycle through two gates. A record is
  // accepted by the sink when its last beat leaves the buffer, so the job end waits until the
  // buffer is empty. An abort drops a waiting job end,
  // because the job has not ended yet and the abort drain waits for the buffer too.
  rec_req_t rec_port;
  logic     rec_skid_ready;
  logic     job_end_wait_q;

  tme_skid #(
      .T(rec_req_t)
  ) u_rec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_out.tvalid),
      .in_ready_o (rec_skid_ready),
      .in_data_i  (rec_out),
      .out_valid_o(rec_port_valid),
      .out_ready_i(rec_rsp_i.tready),
      .out_data_o (rec_port)
  );

  // The buffer's data flops have no reset, so TLAST is qualified by TVALID to stay known
  always_comb begin
    rec_req_o = rec_port;
    rec_req_o.tvalid = rec_port_valid;
    rec_req_o.tlast = rec_port_valid && rec_port.tlast;
    rec_out_rsp = rec_rsp_i;
    rec_out_rsp.tready = rec_skid_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_end_wait_q <= 1'b0;
    end else if (abort || job_end) begin
      job_end_wait_q <= 1'b0;
    end else if (out_job_end) begin
      job_end_wait_q <= 1'b1;
    end
  end

  assign job_end = job_end_wait_q && !rec_port_valid;

  // Job end at the ports
  // An ABORT write is judged against the end that the ports see. job_end comes up to two cycles
  // later, because tme_out reports its end a cycle after the last write response and the end
  // waits here a cycle more. The flag holds from the cycle of the later of the two last
  // handshakes until job_end.
  logic out_ended;
  logic rec_port_empty;

  assign out_ended = (out_end_on_resp && axi_rsp_i.b_valid && axi_req_o.b_ready) || out_job_end ||
      job_end_wait_q;
  assign rec_port_empty = !rec_port_valid || (rec_rsp_i.tready && rec_port.tlast);
  assign job_ended = out_ended && rec_port_empty;

  // Record events at the port
  // tme_out reports a marked or budget-stopped record when its last beat enters the skid buffer,
  // and we hold the report until the sink takes that beat. A record is far longer than the buffer,
  // so one flag of each kind is enough.
  logic rec_port_last;
  logic marked_wait_q;
  logic budget_wait_q;

  assign rec_port_last = rec_port_valid && rec_rsp_i.tready && rec_port.tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_wait_q <= 1'b0;
      budget_wait_q <= 1'b0;
      marked_accepted_q <= 1'b0;
      budget_accepted_q <= 1'b0;
    end else begin
      marked_wait_q <= (marked_record || marked_wait_q) && !rec_port_last;
      budget_wait_q <= (budget_record || budget_wait_q) && !rec_port_last;
      marked_accepted_q <= (marked_record || marked_wait_q) && rec_port_last;
      budget_accepted_q <= (budget_record || budget_wait_q) && rec_port_last;
    end
  end

  // Unused status
  logic unused_status;
  // Lanes refine the same CTU, so lane 0 gives the token and the source buffer
  logic unused_lanes;

  always_comb begin
    unused_lanes = 1'b0;
    for (int lane = 1; lane < Lanes; lane++) begin
      unused_lanes ^= ^{fme_out_tok[lane], fme_src_buffer[lane]};
    end
  end

  assign unused_status = ^{busy, fetch_count, searched_count, unused_lanes};

  // Abort drain
  logic abort_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pending_q <= 1'b0;
    end else if (abort) begin
      abort_pending_q <= 1'b1;
    end else if (abort_done) begin
      abort_pending_q <= 1'b0;
    end
  end

  assign abort_done = abort_pending_q && rd_idle && win_idle && out_idle && (&fme_idle) &&
      bi_idle && !rec_port_valid;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q_ready |-> fetch_q_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   searched_valid && !searched_ready |=> searched_valid);

  a_record_event_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   marked_wait_q || budget_wait_q |-> rec_port_valid)
  else $error("tme_top: record event waits with no beat at the port");

  a_record_event_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(marked_record && marked_wait_q) && !(budget_record && budget_wait_q))
  else $error("tme_top: record event of two records in the skid buffer");

  a_job_ended_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ended |-> busy)
  else $error("tme_top: job end at the ports with no job running");

  a_job_ended_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_ended && !job_end && !abort |=> job_ended)
  else $error("tme_top: job end at the ports dropped before the job end");

  a_job_ended_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_ended && !abort && !abort_pending_q |-> ##[0:2] job_end)
  else $error("tme_top: job end more than two cycles after the ports saw it");

  // Lanes finish the same CTU
  for (genvar lane = 1; lane < Lanes; lane++) begin : g_lane_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        searched_valid && lane_enabled[lane] |-> done_token[lane] == done_token[0]);
  end

endmodule
