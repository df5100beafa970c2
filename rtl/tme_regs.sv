// Register file, job queue and job control
//
// APB accesses are decoded in the setup phase, which also registers the read data and starts a
// microcode RAM read, so the access phase never waits. PUSH copies the staging set into a 4-entry
// queue. The head job is validated as soon as it reaches the head, fetching its program from the
// RAM in 16 word reads, and it starts or is rejected once the engine is idle. ABORT starts a drain
// of the running job when its tag matches and reports abort-done when the drain ends.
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
    input  logic                                        abort_done_i,
    input  logic                                        marked_i,
    input  logic                                        budget_stop_i,
    input  logic                                        rd_err_valid_i,
    input  err_report_t                                 rd_err_i,
    input  logic                                        wr_err_valid_i,
    input  err_report_t                                 wr_err_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned StageWords = 18;
  localparam int unsigned StepWords = NumPrograms * StepsPerProgram * 2;
  localparam int unsigned StepAddrBits = $clog2(StepWords);
  localparam int unsigned FetchBits = $clog2(StepsPerProgram * 2);
  localparam int unsigned NumInt = 7;
  localparam logic [31:0] IdValue = 32'h544D_4530;
  localparam logic [3:0] QueueFull = 4'(QueueDepth);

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

  typedef enum logic [2:0] {
    ValIdle,
    ValFetch,
    ValLast,
    ValCheck,
    ValWait,
    ValDone
  } val_state_e;

  // A queued job keeps the high bit of its metric field for validation, since job_t holds only
  // the SAD select
  typedef struct packed {
    logic metric_high;
    job_t job;
  } queued_t;

  // Register word of a job descriptor, in staging order
  // verilator lint_off UNUSEDSIGNAL
  // The derived counts have no register word
  function automatic logic [31:0] job_word(job_t job, logic [4:0] word_index);
    logic [31:0] value;
    case (word_index)
      5'd0: value = {3'b0, job.height, 3'b0, job.width};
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
        next.width  = data[12:0];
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
      default: ;
    endcase
    return next;
  endfunction

  // CTU and block counts of a job, ceil by add and shift
  function automatic job_t job_derive(job_t job);
    job_t next;
    next = job;
    next.ctu_cols = 7'(({1'b0, job.width} + 14'd63) >> 6);
    next.ctu_rows = 6'(({1'b0, job.height} + 14'd63) >> 6);
    next.block_cols = 9'(({1'b0, job.width} + 14'd15) >> 4);
    next.block_rows = 8'(({1'b0, job.height} + 14'd15) >> 4);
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
  logic step_read_written_q;
  logic [31:0] read_data;
  logic error;
  logic error_q;

  // State at the start of the access phase, taken in the setup phase
  logic running_next;
  logic draining_next;
  logic [TagBits-1:0] tag_next;
  logic [$clog2(QueueDepth+1)-1:0] count_next;
  logic tables_open_q;
  logic queue_full_q;
  logic abort_open_q;
  logic tag_match_q;

  // Registers
  job_t stage_q;
  logic stage_metric_high_q;
  job_t job_q;
  program_t program_q;
  logic [NumQp-1:0][LambdaBits-1:0] lambda_q;
  logic [StepWords-1:0] word_written_q;
  logic [NumInt-1:0] int_status_q;
  logic [NumInt-1:0] int_enable_q;
  logic [NumInt-1:0] int_status_d;
  logic [NumInt-1:0] int_enable_d;
  logic [NumInt-1:0] int_set;
  logic [NumInt-1:0] int_clear;
  logic irq_q;
  logic [31:0] done_info;
  logic [31:0] cycles;
  logic [31:0] budget_info;
  logic [31:0] err_addr;
  logic [31:0] err_info;
  logic [TagBits-1:0] reject_tag_q;
  reject_e reject_reason_q;
  logic [TagBits-1:0] abort_tag_q;
  logic abort_stopped_q;

  // Job state
  logic running_q;
  logic draining_q;
  logic job_start_q;
  logic job_done;
  logic drain_done;

  // Queue
  logic queue_push;
  logic queue_valid;
  queued_t queue_entry;
  queued_t queue_head;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  logic queue_full;
  logic push_write;
  logic push_refused;

  // Validation
  val_state_e val_state_q;
  job_t cand_q;
  logic cand_metric_high_q;
  program_t cand_program_q;
  logic [FetchBits-1:0] fetch_word_q;
  logic fetch_issue;
  logic read_pending_q;
  logic [FetchBits-1:0] read_word_q;
  logic read_written_q;
  logic check_valid;
  logic check_done;
  reject_e check_reason;
  reject_e val_reason_q;
  logic decide;
  logic start_job;
  logic reject_job;

  // Microcode RAM
  logic ram_en;
  logic ram_we;
  logic [StepAddrBits-1:0] ram_addr;
  logic [31:0] ram_rdata;
  logic step_read;
  logic step_write;

  // Table and register writes
  logic table_write;
  logic abort_write;
  logic abort_hit;
  logic abort_miss;
  logic abort_late_q;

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
      SelIntStatus: read_value = 32'(int_status_q);
      SelIntEnable: read_value = 32'(int_enable_q);
      SelDoneInfo: read_value = done_info;
      SelCycles: read_value = cycles;
      SelBudgetInfo: read_value = budget_info;
      SelErrAddr: read_value = err_addr;
      SelErrInfo: read_value = err_info;
      SelRejectInfo: read_value = {12'b0, reject_reason_q, reject_tag_q};
      SelAbortInfo: read_value = {15'b0, abort_stopped_q, abort_tag_q};
      SelStage: begin
        read_value = job_word(stage_q, 5'(word - WordStage));
        if (word == WordStageFme) read_value[1] = stage_metric_high_q;
      end
      SelShadow: read_value = running_q ? job_word(job_q, 5'(word - WordShadow)) : '0;
      SelLambda: read_value = (word < WordLambda + 10'(NumQp)) ? 32'(lambda_q[word[5:0]]) : '0;
      default: read_value = '0;
    endcase
  end

  // The access phase acts on the state that the setup phase saw coming, so no APB output depends
  // on an APB input in the same cycle.
  assign running_next = start_job || (running_q && !job_done && !drain_done);
  assign draining_next = draining_q && !drain_done;
  assign tag_next = start_job ? cand_q.tag : job_q.tag;
  assign count_next = queue_count - 3'(decide);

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
      step_read_written_q <= 1'b0;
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
        step_read_written_q <= word_written_q[word[7:0]];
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

  assign read_data = step_read_q ? (step_read_written_q ? ram_rdata : '0) : prdata_q;

  // Write actions
  assign table_write = access_write && (sel_q == SelLambda || sel_q == SelStep);
  assign push_write = access_write && (sel_q == SelPush);
  assign push_refused = push_write && queue_full_q;
  assign queue_push = push_write && !queue_full_q;
  assign abort_write = access_write && (sel_q == SelAbort);
  assign abort_hit = abort_write && abort_open_q && tag_match_q && !job_end_i;
  assign abort_miss = abort_write && !draining_q && !abort_hit;

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.prdata = read_data;
    apb_rsp_o.pslverr = error_q;
  end

  // Staging, enable and lambda table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_metric_high_q <= 1'b0;
      int_enable_q <= '0;
      lambda_q <= '0;
      word_written_q <= '0;
    end else begin
      if (access_write && sel_q == SelStage) begin
        stage_q <= job_write(stage_q, index_q[4:0], apb_req_i.pwdata);
        if (index_q == 8'(WordStageFme - WordStage)) stage_metric_high_q <= apb_req_i.pwdata[1];
      end
      int_enable_q <= int_enable_d;
      if (table_write && tables_open_q && sel_q == SelLambda) begin
        for (int q = 0; q < NumQp; q++) begin
          if (index_q == 8'(q)) lambda_q[q] <= apb_req_i.pwdata[LambdaBits-1:0];
        end
      end
      if (step_write) begin
        word_written_q[index_q] <= 1'b1;
      end
    end
  end

  assign int_enable_d = (access_write && sel_q == SelIntEnable) ?
      apb_req_i.pwdata[NumInt-1:0] : int_enable_q;

  // Lambda lookup, one cycle
  logic [Lanes-1:0][5:0] lookup_qp;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lookup_qp[lane] = (lambda_qp_i[lane] > 6'(NumQp - 1)) ? 6'(NumQp - 1) : lambda_qp_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_o <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int q = 0; q < NumQp; q++) begin
          if (lookup_qp[lane] == 6'(q)) lambda_o[lane] <= lambda_q[q];
        end
      end
    end
  end

  // Microcode store
  assign step_read = prep && step_addr && !apb_req_i.pwrite;
  assign step_write = table_write && tables_open_q && (sel_q == SelStep);
  assign fetch_issue = (val_state_q == ValFetch) && !step_read && !step_write;
  assign ram_en = step_read || step_write || fetch_issue;
  assign ram_we = step_write;

  always_comb begin
    if (step_read) begin
      ram_addr = word[7:0];
    end else if (step_write) begin
      ram_addr = index_q;
    end else begin
      ram_addr = {cand_q.program_index, fetch_word_q};
    end
  end

  tme_ram_sp #(
      .Depth(StepWords),
      .Width(32)
  ) u_step_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(apb_req_i.pwdata),
      .rdata_o(ram_rdata)
  );

  // Job queue
  assign queue_entry.metric_high = stage_metric_high_q;
  assign queue_entry.job = stage_q;

  tme_regs_queue #(
      .entry_t(queued_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .entry_i(queue_entry),
      .pop_i  (decide),
      .valid_o(queue_valid),
      .head_o (queue_head),
      .count_o(queue_count),
      .full_o (queue_full)
  );

  // Head validation, ahead of the start so that a job can follow the previous one at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_state_q <= ValIdle;
      cand_q <= '0;
      cand_metric_high_q <= 1'b0;
      cand_program_q <= '0;
      fetch_word_q <= '0;
      read_pending_q <= 1'b0;
      read_word_q <= '0;
      read_written_q <= 1'b0;
      val_reason_q <= RejNone;
    end else begin
      read_pending_q <= fetch_issue;
      if (fetch_issue) begin
        read_word_q <= fetch_word_q;
        read_written_q <= word_written_q[{cand_q.program_index, fetch_word_q}];
        fetch_word_q <= fetch_word_q + 1'b1;
      end
      if (read_pending_q) begin
        if (read_word_q[0]) begin
          cand_program_q[read_word_q[3:1]][63:32] <= read_written_q ? ram_rdata : '0;
        end else begin
          cand_program_q[read_word_q[3:1]][31:0] <= read_written_q ? ram_rdata : '0;
        end
      end

      case (val_state_q)
        ValIdle: begin
          if (queue_valid) begin
            cand_q <= job_derive(queue_head.job);
            cand_metric_high_q <= queue_head.metric_high;
            fetch_word_q <= '0;
            val_state_q <= ValFetch;
          end
        end
        ValFetch: begin
          if (fetch_issue && fetch_word_q == '1) val_state_q <= ValLast;
        end
        ValLast:  val_state_q <= ValCheck;
        ValCheck: val_state_q <= ValWait;
        ValWait: begin
          if (check_done) begin
            val_reason_q <= check_reason;
            val_state_q  <= ValDone;
          end
        end
        ValDone: begin
          if (decide) val_state_q <= ValIdle;
        end
        default:  val_state_q <= ValIdle;
      endcase
    end
  end

  assign check_valid = val_state_q == ValCheck;

  tme_regs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (check_valid),
      .job_i    (cand_q),
      .metric_i ({cand_metric_high_q, cand_q.metric_sad}),
      .program_i(cand_program_q),
      .valid_o  (check_done),
      .reason_o (check_reason)
  );

  assign decide = (val_state_q == ValDone) && !running_q;
  assign start_job = decide && (val_reason_q == RejNone);
  assign reject_job = decide && (val_reason_q != RejNone);

  // Running job, abort and drain
  assign job_done = job_end_i && running_q && !draining_q;
  assign drain_done = abort_done_i && draining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      draining_q <= 1'b0;
      job_start_q <= 1'b0;
      abort_late_q <= 1'b0;
      job_q <= '0;
      program_q <= '0;
    end else begin
      job_start_q  <= start_job;
      abort_late_q <= abort_hit && job_start_q;
      if (start_job) begin
        running_q <= 1'b1;
        job_q <= cand_q;
        program_q <= cand_program_q;
      end
      if (abort_hit) draining_q <= 1'b1;
      if (job_done || drain_done) begin
        running_q  <= 1'b0;
        draining_q <= 1'b0;
      end
    end
  end

  assign job_o = job_q;
  assign program_o = program_q;
  assign job_start_o = job_start_q;
  // An abort that meets the start pulse is passed on a cycle later, so that no unit sees both
  assign abort_o = (abort_hit && !job_start_q) || abort_late_q;
  assign busy_o = running_q;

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

  // Reject and abort reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_tag_q <= '0;
      reject_reason_q <= RejNone;
      abort_tag_q <= '0;
      abort_stopped_q <= 1'b0;
    end else begin
      if (reject_job) begin
        reject_tag_q <= cand_q.tag;
        reject_reason_q <= val_reason_q;
      end
      if (abort_miss) begin
        abort_tag_q <= apb_req_i.pwdata[TagBits-1:0];
        abort_stopped_q <= 1'b0;
      end else if (drain_done) begin
        abort_tag_q <= job_q.tag;
        abort_stopped_q <= 1'b1;
      end
    end
  end

  // Interrupt status, a set wins over a clear in the same cycle
  always_comb begin
    int_set = '0;
    int_set[IntDone] = job_done;
    int_set[IntRejected] = reject_job;
    int_set[IntMarked] = marked_i;
    int_set[IntWriteError] = wr_err_valid_i;
    int_set[IntOverflow] = push_refused;
    int_set[IntAbortDone] = abort_miss || drain_done;
    int_set[IntBudgetStop] = budget_stop_i;
    int_clear = (access_write && sel_q == SelIntStatus) ? apb_req_i.pwdata[NumInt-1:0] : '0;
    int_status_d = (int_status_q & ~int_clear) | int_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      irq_q <= |(int_status_d & int_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Assertions
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !apb_rsp_o.pready)
  else $error("tme_regs: PREADY high in reset");

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full)
  else $error("tme_regs: push into a full queue");

  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_o |-> busy_o && !abort_o)
  else $error("tme_regs: job start while not busy");

  a_abort_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort_o |-> running_q && (draining_q == abort_late_q))
  else $error("tme_regs: abort with no running job");

  a_drain_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q |-> running_q)
  else $error("tme_regs: drain without a job");

  a_ram_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_read && step_write))
  else $error("tme_regs: microcode RAM read and write in one cycle");

  a_fetch_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != ValIdle |-> queue_valid)
  else $error("tme_regs: validation without a head job");

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(int_status_q & int_enable_q))
  else $error("tme_regs: irq_o differs from INT_STATUS and INT_ENABLE");

endmodule
