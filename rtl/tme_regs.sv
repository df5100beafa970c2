// APB register file and job control
//
// APB accesses are decoded in the setup phase, which also registers the read data and starts a
// microcode RAM read, so the access phase never waits. This module holds the decode and the
// staging registers. The job queue, validation and abort live in tme_regs_job, the tables in
// tme_regs_tables, interrupts in tme_regs_int and the job statistics in tme_regs_stats.
module tme_regs
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type apb_req_t = tme_pkg::apb_req_t,
    parameter type apb_rsp_t = tme_pkg::apb_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  apb_req_t                                    apb_req_i,
    output apb_rsp_t                                    apb_rsp_o,
    output logic                                        irq_o,
    output job_t                                        job_o,
    output logic                                        job_start_o,
    output logic                                        abort_o,
    output logic                                        busy_o,
    output program_t                                    program_o,
    input  logic        [Cfg.Lanes-1:0][           5:0] lambda_qp_i,
    output logic        [Cfg.Lanes-1:0][LambdaBits-1:0] lambda_o,
    input  logic                                        job_end_i,
    input  logic                                        job_ended_i,
    input  logic                                        abort_done_i,
    input  logic                                        marked_i,
    input  logic                                        budget_stop_i,
    input  logic                                        rd_err_valid_i,
    input  err_report_t                                 rd_err_i,
    input  logic                                        wr_err_valid_i,
    input  err_report_t                                 wr_err_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned StageWords = 19;
  localparam int unsigned StepWords = NumPrograms * StepsPerProgram * 2;
  localparam int unsigned StepAddrBits = $clog2(StepWords);
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);
  localparam int unsigned NumInt = 7;
  localparam logic [31:0] IdValue = 32'h544D_4530;
  localparam logic [3:0] QueueFull = 4'(QueueDepth);

  // Defined bits of the low and high word of a step, which a read returns with the rest as zero
  localparam step_t StepFields = '{
      reserved_hi: '0,
      corner: '1,
      half_h: '1,
      half_w: '1,
      reserved_lo: '0,
      off_y: '1,
      off_x: '1,
      reserved_rate: '0,
      rate: '1,
      last: '1,
      src: '1
  };
  localparam logic [1:0][31:0] StepWordFields = StepFields;

  // Word addresses, paddr[11:2]
  localparam logic [9:0] WordId = 10'h000;
  localparam logic [9:0] WordBuild = 10'h001;
  localparam logic [9:0] WordStatus = 10'h002;
  localparam logic [9:0] WordAbort = 10'h003;
  localparam logic [9:0] WordIntStatus = 10'h004;
  localparam logic [9:0] WordIntEnable = 10'h005;
  localparam logic [9:0] WordDoneInfo = 10'h006;
  localparam logic [9:0] WordRejectInfo = 10'h007;
  localparam logic [9:0] WordAbortInfo = 10'h008;
  localparam logic [9:0] WordPush = 10'h009;
  localparam logic [9:0] WordCycles = 10'h00A;
  localparam logic [9:0] WordBudgetInfo = 10'h00B;
  localparam logic [9:0] WordErrAddr = 10'h00C;
  localparam logic [9:0] WordErrInfo = 10'h00D;
  localparam logic [9:0] WordStage = 10'h010;
  localparam logic [9:0] WordStageFme = 10'h021;
  localparam logic [9:0] WordShadow = 10'h030;
  localparam logic [9:0] WordLambda = 10'h080;
  localparam logic [9:0] WordStep = 10'h100;

  // INT_STATUS bits
  localparam int unsigned IntDone = 0;
  localparam int unsigned IntRejected = 1;
  localparam int unsigned IntMarked = 2;
  localparam int unsigned IntWriteError = 3;
  localparam int unsigned IntOverflow = 4;
  localparam int unsigned IntAbortDone = 5;
  localparam int unsigned IntBudgetStop = 6;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelBuild,
    SelStatus,
    SelAbort,
    SelIntStatus,
    SelIntEnable,
    SelDoneInfo,
    SelRejectInfo,
    SelAbortInfo,
    SelPush,
    SelCycles,
    SelBudgetInfo,
    SelErrAddr,
    SelErrInfo,
    SelStage,
    SelShadow,
    SelLambda,
    SelStep
  } sel_e;

  // Register word of a job descriptor, in staging order
  // verilator lint_off UNUSEDSIGNAL
  // The derived counts have no register word
  function automatic logic [31:0] job_word(job_t job, logic [4:0] word_index);
    logic [31:0] value;
    case (word_index)
      5'd0: value = {3'b0, job.height, 2'b0, job.width};
      5'd1:
      value = {
        job.tag,
        4'b0,
        job.program_index,
        1'b0,
        job.bi,
        job.amp,
        job.refine,
        job.temporal,
        job.num_refs,
        job.bit10
      };
      5'd2: value = {8'b0, job.range_y, 8'b0, job.range_x};
      5'd3: value = {12'b0, job.budget};
      5'd4: value = job.src_base;
      5'd5: value = job.src_stride;
      5'd6: value = job.ref_base[0];
      5'd7: value = job.ref_stride[0];
      5'd8: value = job.ref_base[1];
      5'd9: value = job.ref_stride[1];
      5'd10: value = job.qp_base;
      5'd11: value = job.qp_stride;
      5'd12: value = job.fin_base;
      5'd13: value = job.fin_stride;
      5'd14: value = job.fout_base;
      5'd15: value = job.fout_stride;
      5'd16: value = {job.tscale[1], job.tscale[0]};
      5'd17: value = {16'b0, job.satd_clip, 7'b0, job.metric_sad};
      5'd18: value = {8'b0, job.tile_col_count, 9'b0, job.tile_first_col};
      default: value = '0;
    endcase
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic job_t job_write(job_t job, logic [4:0] word_index, logic [31:0] data);
    job_t next;
    next = job;
    case (word_index)
      5'd0: begin
        next.width  = data[13:0];
        next.height = data[28:16];
      end
      5'd1: begin
        next.bit10 = data[0];
        next.num_refs = data[2:1];
        next.temporal = data[3];
        next.refine = data[4];
        next.amp = data[5];
        next.bi = data[6];
        next.program_index = data[11:8];
        next.tag = data[31:16];
      end
      5'd2: begin
        next.range_x = data[7:0];
        next.range_y = data[23:16];
      end
      5'd3: next.budget = data[BudgetBits-1:0];
      5'd4: next.src_base = data;
      5'd5: next.src_stride = data;
      5'd6: next.ref_base[0] = data;
      5'd7: next.ref_stride[0] = data;
      5'd8: next.ref_base[1] = data;
      5'd9: next.ref_stride[1] = data;
      5'd10: next.qp_base = data;
      5'd11: next.qp_stride = data;
      5'd12: next.fin_base = data;
      5'd13: next.fin_stride = data;
      5'd14: next.fout_base = data;
      5'd15: next.fout_stride = data;
      5'd16: next.tscale = data;
      5'd17: begin
        next.metric_sad = data[0];
        next.satd_clip  = data[15:8];
      end
      5'd18: begin
        next.tile_first_col = data[CtuColBits-1:0];
        next.tile_col_count = data[23:16];
      end
      default: ;
    endcase
    return next;
  endfunction

  // APB phases
  logic pready_q;
  logic prep;
  logic access;
  logic access_write;
  sel_e sel;
  sel_e sel_q;
  logic [7:0] index;
  logic [7:0] index_q;
  logic [9:0] word;
  logic step_addr;
  logic [31:0] read_value;
  logic [31:0] prdata_q;
  logic step_read_q;
  logic [31:0] read_data;
  logic error;
  logic error_q;

  // State at the start of the access phase, taken in the setup phase
  logic running_next;
  logic draining_next;
  logic [TagBits-1:0] tag_next;
  logic [CountBits-1:0] count_next;
  logic tables_open_q;
  logic queue_full_q;
  logic abort_open_q;
  logic tag_match_q;

  // Staging registers
  job_t stage_q;
  logic stage_metric_high_q;

  // Job control
  job_t job_q;
  logic running_q;
  logic draining_q;
  logic start_job;
  logic job_done;
  logic reject_job;
  logic abort_done;
  logic [CountBits-1:0] queue_count;
  logic queue_full;
  logic queue_push;
  logic push_write;
  logic push_refused;
  logic abort_write;
  logic table_write;
  logic [31:0] reject_info;
  logic [31:0] abort_info;

  // Tables
  logic lambda_write;
  logic [LambdaBits-1:0] lambda_read;
  logic step_read;
  logic step_write;
  logic fetch_valid;
  logic fetch_ready;
  logic [StepAddrBits-1:0] fetch_addr;
  logic [31:0] step_data;

  // Interrupts and statistics
  logic [NumInt-1:0] int_status;
  logic [NumInt-1:0] int_enable;
  logic [NumInt-1:0] int_set;
  logic [NumInt-1:0] int_clear;
  logic [31:0] done_info;
  logic [31:0] cycles;
  logic [31:0] budget_info;
  logic [31:0] err_addr;
  logic [31:0] err_info;

  logic unused_req;
  assign unused_req = ^{apb_req_i.pprot, apb_req_i.pstrb};

  assign prep = apb_req_i.psel && (!apb_req_i.penable || !pready_q);
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign access_write = access && apb_req_i.pwrite;
  assign word = apb_req_i.paddr[11:2];

  // Microcode words are also decoded apart, to keep the step RAM's read port off the full decode.
  assign step_addr = apb_req_i.paddr[1:0] == 2'b00 && word >= WordStep &&
      word < WordStep + 10'(StepWords);

  // Address decode
  always_comb begin
    sel   = SelNone;
    index = '0;
    if (apb_req_i.paddr[1:0] == 2'b00) begin
      if (step_addr) begin
        sel   = SelStep;
        index = word[7:0];
      end else if (word >= WordLambda && word < WordLambda + 10'(NumQp)) begin
        sel   = SelLambda;
        index = 8'(word - WordLambda);
      end else if (word >= WordShadow && word < WordShadow + 10'(StageWords)) begin
        sel   = SelShadow;
        index = 8'(word - WordShadow);
      end else if (word >= WordStage && word < WordStage + 10'(StageWords)) begin
        sel   = SelStage;
        index = 8'(word - WordStage);
      end else begin
        case (word)
          WordId: sel = SelId;
          WordBuild: sel = SelBuild;
          WordStatus: sel = SelStatus;
          WordAbort: sel = SelAbort;
          WordIntStatus: sel = SelIntStatus;
          WordIntEnable: sel = SelIntEnable;
          WordDoneInfo: sel = SelDoneInfo;
          WordRejectInfo: sel = SelRejectInfo;
          WordAbortInfo: sel = SelAbortInfo;
          WordPush: sel = SelPush;
          WordCycles: sel = SelCycles;
          WordBudgetInfo: sel = SelBudgetInfo;
          WordErrAddr: sel = SelErrAddr;
          WordErrInfo: sel = SelErrInfo;
          default: sel = SelNone;
        endcase
      end
    end
  end

  // Read data, taken in the setup phase. The tables are indexed straight from the address, so their
  // multiplexers work alongside the decode.
  always_comb begin
    read_value = '0;
    case (sel)
      SelId: read_value = IdValue;
      SelBuild:
      read_value = {
        8'(Cfg.SadDim),
        8'(Cfg.RangeY),
        8'(Cfg.RangeX),
        3'b0,
        Cfg.SampleBits > 8,
        Cfg.Bi,
        Cfg.Amp,
        2'(Lanes)
      };
      SelStatus:
      read_value = {
        running_q ? job_q.tag : 16'h0, 10'b0, queue_full, queue_count, draining_q, running_q
      };
      SelIntStatus: read_value = 32'(int_status);
      SelIntEnable: read_value = 32'(int_enable);
      SelDoneInfo: read_value = done_info;
      SelCycles: read_value = cycles;
      SelBudgetInfo: read_value = budget_info;
      SelErrAddr: read_value = err_addr;
      SelErrInfo: read_value = err_info;
      SelRejectInfo: read_value = reject_info;
      SelAbortInfo: read_value = abort_info;
      SelStage: begin
        read_value = job_word(stage_q, 5'(word - WordStage));
        if (word == WordStageFme) read_value[1] = stage_metric_high_q;
      end
      SelShadow: read_value = running_q ? job_word(job_q, 5'(word - WordShadow)) : '0;
      SelLambda: read_value = 32'(lambda_read);
      default: read_value = '0;
    endcase
  end

  // The access phase acts on the state that the setup phase saw coming, so no APB output depends
  // on an APB input in the same cycle.

  always_comb begin
    error = 1'b0;
    case (sel)
      SelNone: error = 1'b1;
      SelId, SelBuild, SelStatus, SelDoneInfo, SelRejectInfo, SelAbortInfo, SelShadow, SelCycles,
          SelBudgetInfo, SelErrAddr, SelErrInfo:
      error = apb_req_i.pwrite;
      SelLambda, SelStep: error = apb_req_i.pwrite && (running_next || count_next != '0);
      SelPush: error = apb_req_i.pwrite && (4'(count_next) == QueueFull);
      SelAbort: error = apb_req_i.pwrite && draining_next;
      default: error = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      sel_q <= SelNone;
      index_q <= '0;
      prdata_q <= '0;
      step_read_q <= 1'b0;
      error_q <= 1'b0;
      tables_open_q <= 1'b0;
      queue_full_q <= 1'b0;
      abort_open_q <= 1'b0;
      tag_match_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (prep) begin
        sel_q <= sel;
        index_q <= index;
        prdata_q <= apb_req_i.pwrite ? '0 : read_value;
        step_read_q <= (sel == SelStep) && !apb_req_i.pwrite;
        error_q <= error;
        tables_open_q <= !running_next && (count_next == '0);
        queue_full_q <= 4'(count_next) == QueueFull;
        abort_open_q <= running_next && !draining_next;
        tag_match_q <= apb_req_i.pwdata[TagBits-1:0] == tag_next;
      end else if (access) begin
        prdata_q <= '0;
        step_read_q <= 1'b0;
        error_q <= 1'b0;
      end
    end
  end

  assign read_data = step_read_q ? (step_data & StepWordFields[index_q[0]]) : prdata_q;

  // Write actions
  assign table_write = access_write && (sel_q == SelLambda || sel_q == SelStep);
  assign push_write = access_write && (sel_q == SelPush);
  assign push_refused = push_write && queue_full_q;
  assign queue_push = push_write && !queue_full_q;
  assign abort_write = access_write && (sel_q == SelAbort);
  assign lambda_write = table_write && tables_open_q && (sel_q == SelLambda);
  assign step_read = prep && step_addr && !apb_req_i.pwrite;
  assign step_write = table_write && tables_open_q && (sel_q == SelStep);

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.prdata = read_data;
    apb_rsp_o.pslverr = error_q;
  end

  // Staging registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_metric_high_q <= 1'b0;
    end else if (access_write && sel_q == SelStage) begin
      stage_q <= job_write(stage_q, index_q[4:0], apb_req_i.pwdata);
      if (index_q == 8'(WordStageFme - WordStage)) stage_metric_high_q <= apb_req_i.pwdata[1];
    end
  end

  // Job queue, validation and the running job
  tme_regs_job #(
      .Cfg(Cfg)
  ) u_job (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (queue_push),
      .stage_i            (stage_q),
      .stage_metric_high_i(stage_metric_high_q),
      .abort_write_i      (abort_write),
      .abort_match_i      (abort_open_q && tag_match_q),
      .abort_tag_i        (apb_req_i.pwdata[TagBits-1:0]),
      .job_end_i          (job_end_i),
      .job_ended_i        (job_ended_i),
      .abort_done_i       (abort_done_i),
      .fetch_valid_o      (fetch_valid),
      .fetch_addr_o       (fetch_addr),
      .fetch_ready_i      (fetch_ready),
      .step_data_i        (step_data),
      .job_o              (job_q),
      .program_o          (program_o),
      .job_start_o        (job_start_o),
      .abort_o            (abort_o),
      .running_o          (running_q),
      .draining_o         (draining_q),
      .start_o            (start_job),
      .done_o             (job_done),
      .reject_o           (reject_job),
      .abort_done_o       (abort_done),
      .running_next_o     (running_next),
      .draining_next_o    (draining_next),
      .tag_next_o         (tag_next),
      .count_o            (queue_count),
      .count_next_o       (count_next),
      .queue_full_o       (queue_full),
      .reject_info_o      (reject_info),
      .abort_info_o       (abort_info)
  );

  assign job_o  = job_q;
  assign busy_o = running_q;

  // Lambda table and microcode store
  tme_regs_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lambda_write_i      (lambda_write),
      .lambda_write_index_i(index_q[5:0]),
      .lambda_write_data_i (apb_req_i.pwdata[LambdaBits-1:0]),
      .lambda_read_index_i (word[5:0]),
      .lambda_read_o       (lambda_read),
      .lambda_qp_i         (lambda_qp_i),
      .lambda_o            (lambda_o),
      .step_read_i         (step_read),
      .step_read_addr_i    (word[StepAddrBits-1:0]),
      .step_write_i        (step_write),
      .step_write_addr_i   (index_q[StepAddrBits-1:0]),
      .step_write_data_i   (apb_req_i.pwdata),
      .fetch_valid_i       (fetch_valid),
      .fetch_addr_i        (fetch_addr),
      .fetch_ready_o       (fetch_ready),
      .step_data_o         (step_data)
  );

  // Interrupts
  always_comb begin
    int_set = '0;
    int_set[IntDone] = job_done;
    int_set[IntRejected] = reject_job;
    int_set[IntMarked] = marked_i;
    int_set[IntWriteError] = wr_err_valid_i;
    int_set[IntOverflow] = push_refused;
    int_set[IntAbortDone] = abort_done;
    int_set[IntBudgetStop] = budget_stop_i;
    int_clear = (access_write && sel_q == SelIntStatus) ? apb_req_i.pwdata[NumInt-1:0] : '0;
  end

  tme_regs_int #(
      .NumInt(NumInt)
  ) u_int (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (int_set),
      .clear_i       (int_clear),
      .enable_write_i(access_write && sel_q == SelIntEnable),
      .enable_i      (apb_req_i.pwdata[NumInt-1:0]),
      .status_o      (int_status),
      .enable_o      (int_enable),
      .irq_o         (irq_o)
  );

  // Job statistics and error capture
  tme_regs_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_job),
      .running_i     (running_q),
      .done_i        (job_done),
      .tag_i         (job_q.tag),
      .marked_i      (marked_i),
      .budget_stop_i (budget_stop_i),
      .rd_err_valid_i(rd_err_valid_i),
      .rd_err_i      (rd_err_i),
      .wr_err_valid_i(wr_err_valid_i),
      .wr_err_i      (wr_err_i),
      .done_info_o   (done_info),
      .cycles_o      (cycles),
      .budget_info_o (budget_info),
      .err_addr_o    (err_addr),
      .err_info_o    (err_info)
  );

  // Assertions
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !apb_rsp_o.pready)
  else $error("tme_regs: PREADY high in reset");

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(prep))
  else $error("tme_regs: access phase without a setup phase");

endmodule
