// Output stage: records, motion field, line buffer and job end
//
// We take one searched CTU at a time. Its sixteen 16x16 results are gathered from every lane
// first, then, once the CTU's settled mark has arrived, the record, the field bursts and the
// line-buffer updates run side by side, and the result buffers are released when all three are
// done. The job end is reported in the cycle after both the last record and the last write
// response have been accepted. An abort lets a record that was already offered finish, starts no
// new burst and waits for the outstanding responses before the stage reports idle.
module tme_out
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type rec_req_t = tme_pkg::rec_req_t,
    parameter type rec_rsp_t = tme_pkg::rec_rsp_t,
    localparam int unsigned Lanes = Cfg.Lanes,
    localparam int unsigned DataBits = Cfg.AxiDataBits
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  job_t                                            job_i,
    input  logic                                            job_start_i,
    input  logic                                            abort_i,
    input  logic                                            tok_valid_i,
    output logic                                            tok_ready_o,
    input  ctu_token_t                                      tok_i,
    input  search_info_t [      Lanes-1:0]                  info_i,
    input  logic                                            mark_valid_i,
    input  mark_t                                           mark_i,
    output logic         [      Lanes-1:0][PuIndexBits-1:0] res_addr_o,
    input  pu_result_t   [      Lanes-1:0]                  res_i,
    output logic         [      Lanes-1:0]                  res_release_o,
    output logic         [BiEntryBits-1:0]                  bi_addr_o,
    input  bi_result_t                                      bi_res_i,
    output logic                                            bi_release_o,
    output rec_req_t                                        rec_req_o,
    input  rec_rsp_t                                        rec_rsp_i,
    output axi_ax_t                                         aw_o,
    output logic                                            aw_valid_o,
    input  logic                                            aw_ready_i,
    output logic         [   DataBits-1:0]                  w_data_o,
    output logic         [ DataBits/8-1:0]                  w_strb_o,
    output logic                                            w_last_o,
    output logic                                            w_valid_o,
    input  logic                                            w_ready_i,
    input  logic         [            1:0]                  b_resp_i,
    input  logic                                            b_valid_i,
    output logic                                            b_ready_o,
    output logic                                            line_valid_o,
    output line_update_t                                    line_o,
    output logic                                            line_done_o,
    output logic                                            record_done_o,
    output logic                                            job_end_o,
    output logic                                            end_on_resp_o,
    output logic                                            marked_o,
    output logic                                            wr_err_o,
    output err_report_t                                     wr_err_report_o,
    output logic                                            budget_stop_o,
    output logic                                            idle_o
);

  localparam int unsigned MarkDepth = 8;

  // Samples in units of 8 right and below a CTU's corner, and blocks right and below it
  typedef logic [WidthBits-4:0] room_x_t;
  typedef logic [HeightBits-4:0] room_y_t;
  typedef logic [BlockColCountBits-1:0] block_cols_t;
  typedef logic [BlockRowCountBits-1:0] block_rows_t;

  typedef enum logic [2:0] {
    CtuIdle,
    CtuGather,
    CtuWait,
    CtuRun,
    CtuRelease
  } ctu_state_e;

  // Job state
  logic in_job_q;
  logic abort_seen_q;
  logic stop;
  logic [Lanes-1:0] lane_en;
  logic bi_en;
  logic [AxiAddrBits-1:0] stride_q;
  logic [AxiAddrBits-1:0] row_addr_q;
  logic [15:0] row_raster_q;

  // CTU context
  ctu_state_e state_q;
  ctu_token_t tok_q;
  search_info_t [Lanes-1:0] info_q;
  mark_t mark_q;
  logic mark_have_q;
  logic [3:0] room_x_q;
  logic [3:0] room_y_q;
  logic [15:0] raster_q;
  logic [AxiAddrBits-1:0] ctu_addr_q;
  logic [2:0] rows_q;
  logic [2:0] entries_q;
  logic last_ctu_q;
  logic tok_take;
  logic tok_accept;
  logic run_start;
  logic run_done;

  // Marks
  logic mark_in_ready;
  logic mark_out_valid;
  logic mark_out_ready;
  mark_t mark_head;
  logic mark_take;
  logic [$clog2(MarkDepth+1)-1:0] mark_count;

  // Engines
  logic rec_idle;
  logic rec_tlast;
  logic rec_marked;
  logic [2:0][RecordBits-1:0] header;
  qmv_t [Lanes-1:0][15:0] mv16;
  logic field_idle;
  logic field_b_done;
  logic [5:0] outstanding;
  logic [15:0][127:0] field_entry;
  logic [1:0] lane_valid;
  logic line_busy_q;
  logic line_end_q;
  logic [1:0] line_index_q;

  // Job end
  logic rec_final_q;
  logic wr_final_q;
  logic rec_final;
  logic wr_final;
  logic resp_final;
  logic job_end;
  logic idle;


  // The token's own error flags are superseded by the settled mark
  logic unused_inputs;
  assign unused_inputs = ^{job_i, tok_q.src_err, tok_q.strip_err, tok_q.field_err, mark_count};

  assign stop = abort_i || abort_seen_q;

  // Job, lanes and row state, local copies of the job fields that feed adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      abort_seen_q <= 1'b0;
      lane_en <= '0;
      bi_en <= 1'b0;
      stride_q <= '0;
      row_addr_q <= '0;
      row_raster_q <= '0;
    end else begin
      if (job_start_i) begin
        in_job_q <= !abort_i;
        abort_seen_q <= abort_i;
        for (int lane = 0; lane < Lanes; lane++) lane_en[lane] <= 32'(job_i.num_refs) > lane;
        bi_en <= Cfg.Bi && job_i.bi;
        stride_q <= job_i.fout_stride;
        row_addr_q <= job_i.fout_base;
        row_raster_q <= '0;
      end else begin
        if (abort_i || job_end) in_job_q <= 1'b0;
        if (abort_i) abort_seen_q <= 1'b1;
        if (tok_accept && tok_i.last_col) begin
          row_addr_q   <= row_addr_q + {stride_q[AxiAddrBits-3:0], 2'b00};
          row_raster_q <= row_raster_q + 16'(job_i.ctu_cols);
        end
      end
    end
  end

  // CTU sequence
  assign tok_ready_o = state_q == CtuIdle;
  // Row state and context follow every token of the job; an abort in the same cycle only stops
  // the sequence, which keeps the late abort pulse off the adders.
  assign tok_accept = tok_valid_i && tok_ready_o && in_job_q;
  assign tok_take = tok_accept && !abort_i;
  assign run_start = (state_q == CtuWait) && mark_have_q && !stop;
  assign run_done = rec_idle && field_idle && !line_busy_q && !line_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtuIdle;
    end else begin
      case (state_q)
        CtuIdle: if (tok_take) state_q <= CtuGather;
        CtuGather: begin
          if (stop) state_q <= CtuIdle;
          else if (rec_idle) state_q <= CtuWait;
        end
        CtuWait: begin
          if (stop) state_q <= CtuIdle;
          else if (run_start) state_q <= CtuRun;
        end
        CtuRun: if (run_done) state_q <= abort_seen_q ? CtuIdle : CtuRelease;
        CtuRelease: state_q <= CtuIdle;
        default: state_q <= CtuIdle;
      endcase
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      res_release_o[lane] = (state_q == CtuRelease) && lane_en[lane];
    end
  end

  assign bi_release_o = (state_q == CtuRelease) && bi_en;

  // Context of the CTU
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_q <= '0;
      info_q <= '0;
      room_x_q <= '0;
      room_y_q <= '0;
      raster_q <= '0;
      ctu_addr_q <= '0;
      rows_q <= '0;
      entries_q <= '0;
      last_ctu_q <= 1'b0;
    end else if (tok_accept) begin
      room_x_t room_x;
      room_y_t room_y;
      block_cols_t cols_left;
      block_rows_t rows_left;
      room_x = job_i.width[WidthBits-1:3] - room_x_t'({tok_i.ctu_x, 3'b000});
      room_y = job_i.height[HeightBits-1:3] - room_y_t'({tok_i.ctu_y, 3'b000});
      cols_left = job_i.block_cols - {1'b0, tok_i.ctu_x, 2'b00};
      rows_left = job_i.block_rows - block_rows_t'({tok_i.ctu_y, 2'b00});
      tok_q <= tok_i;
      info_q <= info_i;
      room_x_q <= (room_x > room_x_t'(8)) ? 4'd8 : room_x[3:0];
      room_y_q <= (room_y > room_y_t'(8)) ? 4'd8 : room_y[3:0];
      raster_q <= row_raster_q + 16'(tok_i.ctu_x);
      ctu_addr_q <= row_addr_q + AxiAddrBits'({tok_i.ctu_x, 6'b0});
      entries_q <= (cols_left > block_cols_t'(4)) ? 3'd4 : cols_left[2:0];
      rows_q <= (rows_left > block_rows_t'(4)) ? 3'd4 : rows_left[2:0];
      last_ctu_q <= tok_i.last_col && tok_i.last_row;
    end
  end

  // Settled marks, flushed between jobs
  assign mark_take = (state_q == CtuGather || state_q == CtuWait) && !mark_have_q &&
      mark_out_valid && in_job_q;
  assign mark_out_ready = mark_take || !in_job_q;

  tme_fifo #(
      .T    (mark_t),
      .Depth(MarkDepth)
  ) u_marks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (mark_valid_i),
      .in_ready_o (mark_in_ready),
      .in_data_i  (mark_i),
      .out_valid_o(mark_out_valid),
      .out_ready_i(mark_out_ready),
      .out_data_o (mark_head),
      .count_o    (mark_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      mark_have_q <= 1'b0;
    end else begin
      if (mark_take) begin
        mark_q <= mark_head;
        mark_have_q <= 1'b1;
      end else if (run_start || state_q == CtuIdle) begin
        mark_have_q <= 1'b0;
      end
    end
  end

  // Header beats
  always_comb begin
    header = '0;
    header[0][7:0] = 8'(tok_q.ctu_x);
    header[0][15:8] = 8'(tok_q.ctu_y);
    header[0][31:16] = job_i.tag;
    header[0][56] = mark_q.marked;
    header[0][57] = tok_q.last_col;
    header[0][58] = tok_q.last_col && tok_q.last_row;
    header[0][59] = mark_q.src_err;
    header[0][60] = mark_q.strip_err;
    header[0][61] = mark_q.field_err;
    header[0][62] = job_i.refine;
    header[0][63] = job_i.temporal;
    header[0][67:66] = job_i.num_refs;
    header[0][68] = job_i.metric_sad;
    header[0][69] = job_i.bi;
    header[0][127:112] = raster_q;
    if (!mark_q.marked) begin
      header[0][37:32] = info_q[0].qp;
      header[0][55:40] = info_q[0].lambda;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_en[lane]) begin
          header[0][64+lane] = info_q[lane].budget_stop;
          header[0][72+20*lane+:20] = info_q[lane].cycles;
          for (int unit = 0; unit < NumUnits; unit++) begin
            header[1+lane][24*unit+:12] = info_q[lane].mvp[unit].x[11:0];
            header[1+lane][24*unit+12+:12] = info_q[lane].mvp[unit].y[11:0];
          end
        end
      end
    end
  end

  // Record and result reads
  tme_out_rec #(
      .Cfg      (Cfg),
      .rec_req_t(rec_req_t),
      .rec_rsp_t(rec_rsp_t)
  ) u_rec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .gather_i     (tok_take),
      .record_i     (run_start),
      .header_i     (header),
      .marked_i     (mark_q.marked),
      .lane_en_i    (lane_en),
      .bi_en_i      (bi_en),
      .amp_i        (job_i.amp),
      .refine_i     (job_i.refine),
      .room_x_i     (room_x_q),
      .room_y_i     (room_y_q),
      .res_addr_o   (res_addr_o),
      .res_i        (res_i),
      .bi_addr_o    (bi_addr_o),
      .bi_res_i     (bi_res_i),
      .mv16_o       (mv16),
      .rec_req_o    (rec_req_o),
      .rec_rsp_i    (rec_rsp_i),
      .tlast_done_o (rec_tlast),
      .marked_done_o(rec_marked),
      .idle_o       (rec_idle)
  );

  // Status pulses leave from flops, a cycle after the last beat, because TREADY would otherwise
  // pass through to them. The header of a record stays put until its last beat has been accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_done_o <= 1'b0;
      marked_o      <= 1'b0;
      budget_stop_o <= 1'b0;
    end else begin
      record_done_o <= rec_tlast;
      marked_o      <= rec_marked;
      budget_stop_o <= rec_tlast && (|header[0][65:64]);
    end
  end

  // Field entries, zero with clear valid bits for a marked CTU or a disabled lane
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_valid[lane] = (lane < Lanes) && lane_en[lane] && !mark_q.marked;
    end
    for (int block = 0; block < 16; block++) begin
      field_entry_t entry;
      entry = '0;
      entry.valid_l0 = lane_valid[0];
      if (lane_valid[0]) entry.mv_l0 = mv16[0][block];
      if (Lanes > 1) begin
        entry.valid_l1 = lane_valid[1];
        if (lane_valid[1]) entry.mv_l1 = mv16[Lanes-1][block];
      end
      field_entry[block] = entry;
    end
  end

  tme_out_field #(
      .Cfg(Cfg)
  ) u_field (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (run_start),
      .stop_i         (stop),
      .addr_i         (ctu_addr_q),
      .stride_i       (stride_q),
      .rows_i         (rows_q),
      .entries_i      (entries_q),
      .entry_i        (field_entry),
      .aw_o           (aw_o),
      .aw_valid_o     (aw_valid_o),
      .aw_ready_i     (aw_ready_i),
      .w_data_o       (w_data_o),
      .w_strb_o       (w_strb_o),
      .w_last_o       (w_last_o),
      .w_valid_o      (w_valid_o),
      .w_ready_i      (w_ready_i),
      .b_resp_i       (b_resp_i),
      .b_valid_i      (b_valid_i),
      .b_ready_o      (b_ready_o),
      .b_done_o       (field_b_done),
      .outstanding_o  (outstanding),
      .wr_err_o       (wr_err_o),
      .wr_err_report_o(wr_err_report_o),
      .idle_o         (field_idle)
  );

  // Line-buffer updates of the bottom block row, then a done pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_busy_q <= 1'b0;
      line_end_q <= 1'b0;
      line_index_q <= '0;
      line_valid_o <= 1'b0;
      line_o <= '0;
      line_done_o <= 1'b0;
    end else begin
      line_valid_o <= 1'b0;
      line_done_o  <= line_end_q;
      line_end_q   <= 1'b0;
      if (run_start) begin
        line_busy_q  <= 1'b1;
        line_index_q <= '0;
      end else if (line_busy_q && stop) begin
        line_busy_q <= 1'b0;
      end else if (line_busy_q) begin
        line_valid_o <= 1'b1;
        line_o <= '0;
        line_o.block_col <= {tok_q.ctu_x, line_index_q};
        for (int lane = 0; lane < Lanes; lane++) begin
          line_o.valid[lane] <= lane_valid[lane];
          if (lane_valid[lane]) begin
            line_o.mv_x[lane] <= mv16[lane][{2'd3, line_index_q}].x;
            line_o.mv_y[lane] <= mv16[lane][{2'd3, line_index_q}].y;
          end
        end
        line_index_q <= line_index_q + 1'b1;
        if ({1'b0, line_index_q} == entries_q - 3'd1) begin
          line_busy_q <= 1'b0;
          line_end_q  <= 1'b1;
        end
      end
    end
  end

  // Job end, in the cycle of the later of the last TLAST and the last write response
  assign rec_final  = rec_final_q || (rec_tlast && last_ctu_q && state_q == CtuRun);
  assign wr_final   = wr_final_q || (field_idle && last_ctu_q && state_q == CtuRun);
  assign resp_final = (outstanding == '0) || (outstanding == 6'd1 && field_b_done);
  assign job_end    = in_job_q && !abort_seen_q && rec_final && wr_final && resp_final;

  // The job's part here ends with the next write response. tme_top watches for that response at
  // its port, where the end of the job is seen a cycle ahead of job_end_o.
  assign end_on_resp_o = in_job_q && !abort_seen_q && rec_final_q && wr_final &&
      outstanding == 6'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_final_q <= 1'b0;
      wr_final_q  <= 1'b0;
    end else if (job_start_i) begin
      rec_final_q <= 1'b0;
      wr_final_q  <= 1'b0;
    end else begin
      if (rec_final) rec_final_q <= 1'b1;
      if (wr_final) wr_final_q <= 1'b1;
    end
  end

  assign idle = (state_q == CtuIdle) && rec_idle && field_idle && (outstanding == '0) &&
      !line_busy_q && !line_end_q && !mark_out_valid && !mark_valid_i && !tok_valid_i;

  // Job end and idle are registered for the same reason as the status pulses. An abort or a job
  // start in the cycle of the end drops the end, as tme_top would have done with it unregistered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_end_o <= 1'b0;
      idle_o    <= 1'b0;
    end else begin
      job_end_o <= job_end && !abort_i && !job_start_i;
      idle_o    <= idle;
    end
  end

  // Assertions
  a_mark_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_i |-> mark_in_ready)
  else $error("tme_out: mark lost, queue full");

  a_mark_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_start |-> mark_q.ctu_x == tok_q.ctu_x && mark_q.ctu_y == tok_q.ctu_y)
  else $error("tme_out: mark of another CTU");

  a_line_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_valid_o |-> {1'b0, line_o.block_col} < job_i.block_cols)
  else $error("tme_out: line update right of the picture");

  // Once the record has left, the end can only come with the last write response, because a
  // response follows the last data beat of its burst
  a_end_on_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_end && rec_final_q |-> end_on_resp_o && field_b_done)
  else $error("tme_out: job end after the record without its last write response");

  a_job_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_o |=> !job_end_o)
  else $error("tme_out: job end repeated");

  a_token_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tok_accept |-> tok_i.ctu_x >= job_i.tile_first_col &&
                       tok_i.ctu_x <= job_i.tile_last_col &&
                       CtuRowCountBits'(tok_i.ctu_y) < job_i.ctu_rows)
  else $error("tme_out: CTU outside the job's tile");

  a_token_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tok_accept |-> tok_i.last_col == (tok_i.ctu_x == job_i.tile_last_col) &&
                       tok_i.last_row == (CtuRowCountBits'(tok_i.ctu_y) + 1'b1 == job_i.ctu_rows))
  else $error("tme_out: last-column or last-row flag does not match the tile");

  a_no_write_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort_seen_q && !aw_valid_o |=> !aw_valid_o)
  else $error("tme_out: burst started after abort");

`ifndef SYNTHESIS
  // Tile scan: row by row from the tile's first column
  logic [CtuColBits-1:0] scan_x_q;
  logic [CtuRowBits-1:0] scan_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_x_q <= '0;
      scan_y_q <= '0;
    end else if (job_start_i) begin
      scan_x_q <= job_i.tile_first_col;
      scan_y_q <= '0;
    end else if (tok_accept) begin
      scan_x_q <= tok_i.last_col ? job_i.tile_first_col : tok_i.ctu_x + 1'b1;
      scan_y_q <= tok_i.last_col ? tok_i.ctu_y + 1'b1 : tok_i.ctu_y;
    end
  end

  a_tile_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tok_accept |-> tok_i.ctu_x == scan_x_q && tok_i.ctu_y == scan_y_q)
  else $error("tme_out: CTU out of tile-scan order");
`endif

endmodule
