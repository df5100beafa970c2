// Unit testbench of tme_regs with its own APB master and a stub of the engine
module tb_regs #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;

  // Build properties as the specification lists them
  localparam int Lanes = Large ? 2 : 1;
  localparam int RangeX = Large ? 128 : 64;
  localparam int RangeY = 64;
  localparam bit HasAmp = Large;
  localparam bit HasBi = Large;
  localparam bit TenBit = Large;
  localparam logic [31:0] BuildWord = Large ? 32'h2040_801E : 32'h1040_4001;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegAbort = 12'h00C;
  localparam logic [11:0] RegIntStatus = 12'h010;
  localparam logic [11:0] RegIntEnable = 12'h014;
  localparam logic [11:0] RegDoneInfo = 12'h018;
  localparam logic [11:0] RegRejectInfo = 12'h01C;
  localparam logic [11:0] RegAbortInfo = 12'h020;
  localparam logic [11:0] RegPush = 12'h024;
  localparam logic [11:0] RegCycles = 12'h028;
  localparam logic [11:0] RegBudgetInfo = 12'h02C;
  localparam logic [11:0] RegErrAddr = 12'h030;
  localparam logic [11:0] RegErrInfo = 12'h034;
  localparam logic [11:0] RegStage = 12'h040;
  localparam logic [11:0] RegShadow = 12'h0C0;
  localparam logic [11:0] RegLambda = 12'h200;
  localparam logic [11:0] RegStep = 12'h400;
  localparam int StageWords = 19;

  // Readable bits of each staging word
  localparam logic [31:0] StageMask[StageWords] = '{
      32'h1FFF_3FFF,
      32'hFFFF_0F7F,
      32'h00FF_00FF,
      32'h000F_FFFF,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      '1,
      32'h0000_FF03,
      32'h00FF_007F
  };

  localparam int IntDone = 0;
  localparam int IntRejected = 1;
  localparam int IntMarked = 2;
  localparam int IntWriteError = 3;
  localparam int IntOverflow = 4;
  localparam int IntAbortDone = 5;
  localparam int IntBudgetStop = 6;
  localparam logic [31:0] IntAll = 32'h7F;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  apb_req_t req;
  apb_rsp_t rsp;
  logic irq;
  job_t job;
  logic job_start;
  logic abort;
  logic busy;
  program_t program_copy;
  logic [Cfg.Lanes-1:0][5:0] lambda_qp;
  logic [Cfg.Lanes-1:0][LambdaBits-1:0] lambda;
  logic job_end;
  logic job_ended;
  logic ports_ended;
  logic abort_done;
  logic marked;
  logic wr_err;
  err_report_t wr_report;
  logic rd_err;
  err_report_t rd_report;
  logic budget_stop;

  always #5 clk = ~clk;

  tme_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .apb_req_i   (req),
      .apb_rsp_o   (rsp),
      .irq_o       (irq),
      .job_o       (job),
      .job_start_o (job_start),
      .abort_o     (abort),
      .busy_o      (busy),
      .program_o   (program_copy),
      .lambda_qp_i (lambda_qp),
      .lambda_o    (lambda),
      .job_end_i   (job_end),
      .job_ended_i (job_ended),
      .abort_done_i(abort_done),
      .marked_i      (marked),
      .budget_stop_i (budget_stop),
      .rd_err_valid_i(rd_err),
      .rd_err_i      (rd_report),
      .wr_err_valid_i(wr_err),
      .wr_err_i      (wr_report)
  );

  // The top reports the job end at its ports from the cycle of the last handshakes, up to two
  // cycles ahead of job_end, and until job_end. Tests that only pulse job_end see both together.
  assign job_ended = job_end || ports_ended;

  // Test state
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int starts = 0;
  int aborts = 0;
  longint start_cycle = -1;
  longint abort_seen_cycle = -1;
  logic [15:0] start_tags[$];
  logic [31:0] stage_model[StageWords];
  logic [31:0] step_model[256];
  logic [15:0] lambda_model[NumQp];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && job_start) begin
      starts <= starts + 1;
      start_tags.push_back(job.tag);
    end
    if (rst_n && job_start) start_cycle <= cycle;
    if (rst_n && abort) begin
      aborts <= aborts + 1;
      abort_seen_cycle <= cycle;
      check(!job_start, "abort in the cycle of a job start");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_regs: %s", what);
    end
  endtask

  // APB master, drives at the falling edge and samples at the rising edge
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    int waits;
    waits = 0;
    @(negedge clk);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb = $urandom();
    req.pprot = $urandom();
    @(negedge clk);
    req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (rsp.pready) break;
      waits++;
    end
    rdata  = rsp.prdata;
    slverr = rsp.pslverr;
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    check(waits == 0, $sformatf("wait state on access to 0x%03x", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    bit slverr;
    apb(addr, 1'b1, data, rdata, slverr);
    check(slverr == expect_err, $sformatf(
          "write 0x%03x PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb(addr, 1'b0, '0, data, slverr);
    check(!slverr, $sformatf("read 0x%03x answered PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    check(data === value, $sformatf("0x%03x reads 0x%08x, expected 0x%08x", addr, data, value));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse(ref logic signal_ref);
    @(negedge clk);
    signal_ref = 1'b1;
    @(negedge clk);
    signal_ref = 1'b0;
  endtask

  // Reference decode of a staged job
  typedef struct {
    int width;
    int height;
    bit bit10;
    int refs;
    bit temporal;
    bit refine;
    bit amp;
    bit bi;
    int prog;
    int tag;
    int range_x;
    int range_y;
    int budget;
    int metric;
    int clip;
    int tile_first;
    int tile_count;
    longint base[6];
    longint stride[6];
  } job_ref_t;

  // Base and stride words: source, L0, L1, QP, field in, field out
  function automatic job_ref_t decode(logic [31:0] words[StageWords]);
    job_ref_t j;
    j.width = words[0] & 32'h3FFF;
    j.height = (words[0] >> 16) & 32'h1FFF;
    j.bit10 = words[1][0];
    j.refs = (words[1] >> 1) & 3;
    j.temporal = words[1][3];
    j.refine = words[1][4];
    j.amp = words[1][5];
    j.bi = words[1][6];
    j.prog = (words[1] >> 8) & 15;
    j.tag = words[1] >> 16;
    j.range_x = words[2] & 32'hFF;
    j.range_y = (words[2] >> 16) & 32'hFF;
    j.budget = words[3] & 32'hF_FFFF;
    j.metric = words[17] & 3;
    j.clip = (words[17] >> 8) & 32'hFF;
    j.tile_first = words[18] & 32'h7F;
    j.tile_count = (words[18] >> 16) & 32'hFF;
    for (int k = 0; k < 6; k++) begin
      j.base[k]   = words[4+2*k];
      j.stride[k] = words[5+2*k];
    end
    return j;
  endfunction

  function automatic bit step_legal(logic [31:0] low, logic [31:0] high, bit first);
    int src;
    int rate;
    int hw;
    int hh;
    int corner;
    src = low[2:0];
    rate = low[5:4];
    hw = high[7:0];
    hh = high[15:8];
    corner = high[23:16];
    if (src > 4) return 0;
    if (first && src == 4) return 0;
    if (rate != 1 && rate != 2) return 0;
    if (hw > RangeX || hh > RangeY) return 0;
    return corner <= ((hw < hh) ? hw : hh);
  endfunction

  // Reject reason of a job from the validation rules, checked in code order
  function automatic int ref_reason(logic [31:0] words[StageWords]);
    job_ref_t j;
    int bps;
    int ctu_cols;
    int block_cols;
    int refs_used;
    int tile_cols;
    longint align;
    bit short_stride;
    bit found_last;
    j = decode(words);
    bps = j.bit10 ? 2 : 1;
    ctu_cols = (j.width + 63) / 64;
    block_cols = (j.width + 15) / 16;
    refs_used = (j.refs < Lanes) ? j.refs : Lanes;
    tile_cols = (j.tile_count != 0) ? j.tile_count : ctu_cols - j.tile_first;

    if (j.width == 0 || j.height == 0 || j.width % 8 != 0 || j.height % 8 != 0 ||
        j.width > 8192 || j.height > 4352)
      return 1;
    if (j.tile_first == 0 && j.tile_count == 0 && j.width > 4096) return 1;
    if (j.bit10 && !TenBit) return 2;

    align = j.base[0] | j.stride[0] | j.base[3] | j.stride[3] | j.base[5] | j.stride[5];
    for (int l = 0; l < refs_used; l++) align |= j.base[1+l] | j.stride[1+l];
    if (j.temporal) align |= j.base[4] | j.stride[4];
    if (align % 64 != 0) return 3;

    short_stride = j.stride[0] < j.width * bps || j.stride[3] < ctu_cols ||
        j.stride[5] < 16 * block_cols;
    for (int l = 0; l < refs_used; l++) if (j.stride[1+l] < j.width * bps) short_stride = 1;
    if (j.temporal && j.stride[4] < 16 * block_cols) short_stride = 1;
    if (short_stride) return 4;

    if (j.refs == 0 || j.refs > Lanes) return 5;
    if (j.range_x == 0 || j.range_x > RangeX || j.range_y == 0 || j.range_y > RangeY) return 6;
    if (j.budget == 0) return 7;

    found_last = 0;
    for (int s = 0; s < 8; s++) begin
      logic [31:0] low;
      logic [31:0] high;
      low  = step_model[16*j.prog+2*s];
      high = step_model[16*j.prog+2*s+1];
      if (!step_legal(low, high, s == 0)) return 8;
      if (low[3]) begin
        found_last = 1;
        break;
      end
    end
    if (!found_last) return 8;

    if ((j.amp && !HasAmp) || (j.bi && !HasBi) || (j.bi && j.refs < 2)) return 9;
    if (j.metric > 1) return 10;
    if (j.tile_first >= ctu_cols) return 11;
    if (j.tile_count != 0 && j.tile_first + j.tile_count > ctu_cols) return 12;
    if (tile_cols > 64) return 13;
    return 0;
  endfunction

  // A job that every rule accepts
  function automatic void valid_job(output logic [31:0] words[StageWords], input int tag,
                                    input int prog);
    int width;
    int height;
    int columns;
    int first;
    width = 8 * $urandom_range(1, 64);
    height = 8 * $urandom_range(1, 40);
    words[0] = {3'b0, 13'(height), 2'b0, 14'(width)};
    words[1] = {16'(tag), 4'b0, 4'(prog), 5'b0, 2'd1, 1'b0};
    words[2] = {8'b0, 8'($urandom_range(1, RangeY)), 8'b0, 8'($urandom_range(1, RangeX))};
    words[3] = $urandom_range(1, 20'hF_FFFF);
    for (int k = 0; k < 6; k++) begin
      words[4+2*k] = {$urandom_range(0, 32'h3FF_FFFF), 6'b0};
      words[5+2*k] = 32'h0000_1000 + 64 * $urandom_range(0, 100);
    end
    words[16] = $urandom();
    words[17] = $urandom();
    words[17][1] = 1'b0;

    // Whole picture, or a tile of it with its count written or left at 0
    columns = (width + 63) / 64;
    first = $urandom_range(0, columns - 1);
    case ($urandom_range(
        0, 2
    ))
      0: words[18] = 32'h0;
      1: words[18] = {8'($urandom()), 8'(0), 9'($urandom()), 7'(first)};
      default:
      words[18] = {
        8'($urandom()), 8'($urandom_range(1, columns - first)), 9'($urandom()), 7'(first)
      };
    endcase
  endfunction

  // A picture above 4096 wide, with strides that fit its rows and field
  function automatic void wide_picture(ref logic [31:0] words[StageWords], input int width,
                                       input int height, input int first, input int count);
    words[0]  = {3'b0, 13'(height), 2'b0, 14'(width)};
    words[18] = {8'b0, 8'(count), 9'b0, 7'(first)};
    for (int k = 0; k < 6; k++) words[5+2*k] = 32'h0000_4000;
  endfunction

  task automatic write_stage(input logic [31:0] words[StageWords]);
    for (int k = 0; k < StageWords; k++) begin
      write_reg(RegStage + 12'(4 * k), words[k], 1'b0);
      stage_model[k] = words[k];
    end
  endtask

  // Defined bits of the low and high step words, as the step word tables give them
  function automatic logic [31:0] step_fields(input int w);
    return (w % 2 == 0) ? 32'h00FF_FF3F : 32'h00FF_FFFF;
  endfunction

  task automatic write_step(input int prog, input int step, input logic [31:0] low,
                            input logic [31:0] high);
    write_reg(RegStep + 12'(64 * prog + 8 * step), low, 1'b0);
    write_reg(RegStep + 12'(64 * prog + 8 * step + 4), high, 1'b0);
    step_model[16*prog+2*step]   = low;
    step_model[16*prog+2*step+1] = high;
  endtask

  // One legal last step in program p
  task automatic simple_program(input int prog);
    write_step(prog, 0, 32'h0000_0018, {8'h00, 8'd2, 8'd4, 8'd4});
  endtask

  task automatic clear_int();
    write_reg(RegIntStatus, IntAll, 1'b0);
  endtask

  // Checks of a job that has just started
  task automatic check_started(input logic [31:0] words[StageWords]);
    job_ref_t j;
    logic [31:0] data;
    int columns;
    j = decode(words);
    check(busy, "busy low after a job start");
    check(job.width == 14'(j.width) && job.height == 13'(j.height), "job size");
    check(job.tag == 16'(j.tag) && job.program_index == 4'(j.prog), "job tag or program");
    check(
        job.num_refs == 2'(j.refs) && job.bit10 == j.bit10 && job.temporal == j.temporal &&
              job.refine == j.refine && job.amp == j.amp && job.bi == j.bi,
        "job flags");
    check(
        job.range_x == 8'(j.range_x) && job.range_y == 8'(j.range_y) && job.budget == 20'(j.budget),
        "job range or budget");
    check(job.metric_sad == j.metric[0] && job.satd_clip == 8'(j.clip), $sformatf(
          "job metric %0d clip %0d, written %0d and %0d",
          job.metric_sad,
          job.satd_clip,
          j.metric,
          j.clip
          ));
    check(
        job.src_base == words[4] && job.src_stride == words[5] && job.ref_base[0] == words[6] &&
              job.ref_stride[0] == words[7] && job.ref_base[1] == words[8] &&
              job.ref_stride[1] == words[9] && job.qp_base == words[10] &&
              job.qp_stride == words[11] && job.fin_base == words[12] &&
              job.fin_stride == words[13] && job.fout_base == words[14] &&
              job.fout_stride == words[15] && job.tscale == words[16],
        "job addresses");
    check(int'(job.ctu_cols) == (j.width + 63) / 64 && int'(job.ctu_rows) == (j.height + 63) / 64,
          $sformatf(
          "CTU counts %0d x %0d for %0d x %0d", job.ctu_cols, job.ctu_rows, j.width, j.height));
    check(
        int'(job.block_cols) == (j.width + 15) / 16 && int'(job.block_rows) == (j.height + 15) / 16,
        "block counts");
    columns = (j.tile_count != 0) ? j.tile_count : (j.width + 63) / 64 - j.tile_first;
    check(
        int'(job.tile_first_col) == j.tile_first && int'(job.tile_col_count) == j.tile_count &&
              int'(job.tile_cols) == columns && int'(job.tile_last_col) == j.tile_first + columns - 1
              && int'(job.tile_ctus) == columns * ((j.height + 63) / 64),
        $sformatf(
        "tile %0d+%0d of %0d columns: %0d+%0d, %0d columns to %0d, %0d CTUs",
        j.tile_first,
        j.tile_count,
        (j.width + 63) / 64,
        job.tile_first_col,
        job.tile_col_count,
        job.tile_cols,
        job.tile_last_col,
        job.tile_ctus
        ));
    for (int s = 0; s < 8; s++) begin
      check(program_copy[s] == {step_model[16*j.prog+2*s+1], step_model[16*j.prog+2*s]}, $sformatf(
            "program copy step %0d", s));
    end
    for (int k = 0; k < StageWords; k++) begin
      expect_reg(RegShadow + 12'(4 * k), words[k] & StageMask[k]);
    end
    read_reg(RegStatus, data);
    check(data[0] && !data[1] && data[31:16] == 16'(j.tag), $sformatf("STATUS 0x%08x", data));
  endtask

  // Push a job and wait until it starts or is rejected
  task automatic push_and_judge(input logic [31:0] words[StageWords], input int expect_code,
                                input bit finish);
    int starts_before;
    logic [31:0] data;
    bit decided;
    starts_before = starts;
    clear_int();
    write_stage(words);
    write_reg(RegPush, $urandom(), 1'b0);
    decided = 0;
    for (int tries = 0; tries < 40 && !decided; tries++) begin
      read_reg(RegIntStatus, data);
      if (starts != starts_before || data[IntRejected]) decided = 1;
    end
    check(decided, "job neither started nor rejected");
    if (expect_code == 0) begin
      check(starts == starts_before + 1 && !data[IntRejected], $sformatf(
            "valid job tag %0d rejected with code %0d", words[1] >> 16, dut.u_job.reject_reason_q));
      if (starts == starts_before + 1) begin
        check_started(words);
        if (finish) begin
          pulse(job_end);
          expect_reg(RegDoneInfo, {16'h0, 16'(words[1] >> 16)});
          read_reg(RegIntStatus, data);
          check(data[IntDone], "done interrupt missing");
          expect_reg(RegStatus, 32'h0);
        end
      end
    end else begin
      check(starts == starts_before, $sformatf("job with reason %0d started", expect_code));
      expect_reg(RegRejectInfo, {12'h0, 4'(expect_code), 16'(words[1] >> 16)});
    end
  endtask

  localparam logic [11:0] StatsRegs[4] = '{RegCycles, RegBudgetInfo, RegErrAddr, RegErrInfo};

  // Reset values and access types
  task automatic test_reset_values();
    expect_reg(RegId, 32'h544D_4530);
    expect_reg(RegBuild, BuildWord);
    expect_reg(RegStatus, 32'h0);
    expect_reg(RegAbort, 32'h0);
    expect_reg(RegIntStatus, 32'h0);
    expect_reg(RegIntEnable, 32'h0);
    expect_reg(RegDoneInfo, 32'h0);
    expect_reg(RegRejectInfo, 32'h0);
    expect_reg(RegAbortInfo, 32'h0);
    expect_reg(RegPush, 32'h0);
    expect_reg(RegCycles, 32'h0);
    expect_reg(RegBudgetInfo, 32'h0);
    expect_reg(RegErrAddr, 32'h0);
    expect_reg(RegErrInfo, 32'h0);
    for (int k = 0; k < StageWords; k++) begin
      expect_reg(RegStage + 12'(4 * k), 32'h0);
      expect_reg(RegShadow + 12'(4 * k), 32'h0);
    end
    for (int q = 0; q < NumQp; q++) expect_reg(RegLambda + 12'(4 * q), 32'h0);
    for (int w = 0; w < 256; w += 7) expect_reg(RegStep + 12'(4 * w), 32'h0);
    expect_reg(RegStep + 12'h3FC, 32'h0);
    check(!irq && !busy, "irq or busy high after reset");
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] value;
    bit slverr;
    logic [11:0] unmapped[] = '{
        12'h038,
        12'h03C,
        12'h08C,
        12'h0BC,
        12'h10C,
        12'h1FC,
        12'h2D0,
        12'h3FC,
        12'h800,
        12'hFFC,
        12'h001,
        12'h042,
        12'h403
    };

    // Staging registers read back their defined bits
    for (int k = 0; k < StageWords; k++) begin
      value = $urandom();
      write_reg(RegStage + 12'(4 * k), value, 1'b0);
      stage_model[k] = value;
      expect_reg(RegStage + 12'(4 * k), value & StageMask[k]);
    end
    write_reg(RegIntEnable, 32'hFFFF_FFFF, 1'b0);
    expect_reg(RegIntEnable, IntAll);
    write_reg(RegIntEnable, 32'h0, 1'b0);
    for (int q = 0; q < NumQp; q++) begin
      value = $urandom();
      write_reg(RegLambda + 12'(4 * q), value, 1'b0);
      lambda_model[q] = value[15:0];
      expect_reg(RegLambda + 12'(4 * q), {16'h0, value[15:0]});
    end
    for (int w = 0; w < 256; w++) begin
      value = $urandom();
      write_reg(RegStep + 12'(4 * w), value, 1'b0);
      step_model[w] = value;
    end
    for (int w = 0; w < 256; w++) expect_reg(RegStep + 12'(4 * w), step_model[w] & step_fields(w));

    // Reserved bits of every step word read as zero
    for (int w = 0; w < 256; w++) begin
      write_reg(RegStep + 12'(4 * w), 32'hFFFF_FFFF, 1'b0);
      step_model[w] = 32'hFFFF_FFFF;
    end
    expect_reg(RegStep, 32'h00FF_FF3F);
    expect_reg(RegStep + 12'h004, 32'h00FF_FFFF);
    for (int w = 2; w < 256; w++) expect_reg(RegStep + 12'(4 * w), step_fields(w));

    // Read-only registers refuse writes and keep their value
    write_reg(RegId, 32'h0, 1'b1);
    expect_reg(RegId, 32'h544D_4530);
    write_reg(RegBuild, 32'h0, 1'b1);
    expect_reg(RegBuild, BuildWord);
    write_reg(RegStatus, 32'hFFFF_FFFF, 1'b1);
    expect_reg(RegStatus, 32'h0);
    write_reg(RegDoneInfo, 32'hFFFF_FFFF, 1'b1);
    expect_reg(RegDoneInfo, 32'h0);
    write_reg(RegRejectInfo, 32'hFFFF_FFFF, 1'b1);
    expect_reg(RegRejectInfo, 32'h0);
    write_reg(RegAbortInfo, 32'hFFFF_FFFF, 1'b1);
    expect_reg(RegAbortInfo, 32'h0);
    foreach (StatsRegs[i]) begin
      write_reg(StatsRegs[i], 32'hFFFF_FFFF, 1'b1);
      expect_reg(StatsRegs[i], 32'h0);
    end
    for (int k = 0; k < StageWords; k++) begin
      write_reg(RegShadow + 12'(4 * k), 32'hFFFF_FFFF, 1'b1);
      expect_reg(RegShadow + 12'(4 * k), 32'h0);
    end

    // Addresses outside the map
    foreach (unmapped[i]) begin
      apb(unmapped[i], 1'b0, '0, data, slverr);
      check(slverr && data == '0, $sformatf("read of unmapped 0x%03x", unmapped[i]));
      apb(unmapped[i], 1'b1, 32'hFFFF_FFFF, data, slverr);
      check(slverr, $sformatf("write of unmapped 0x%03x accepted", unmapped[i]));
    end
    for (int k = 0; k < StageWords; k++) begin
      expect_reg(RegStage + 12'(4 * k), stage_model[k] & StageMask[k]);
    end
    expect_reg(RegIntStatus, 32'h0);
    expect_reg(RegStatus, 32'h0);
  endtask

  // Every reject rule, one field at a time, and jobs that pass
  task automatic test_validation();
    logic [31:0] base[StageWords];
    logic [31:0] words[StageWords];
    int expected;
    int tag;

    for (int p = 0; p < NumPrograms; p++) simple_program(p);
    tag = 100;

    for (int n = 0; n < 3; n++) begin
      valid_job(words, tag++, n);
      check(ref_reason(words) == 0, "base job not valid");
      push_and_judge(words, 0, 1'b1);
    end

    for (int rule = 1; rule <= 13; rule++) begin
      for (int variant = 0; variant < 8; variant++) begin
        valid_job(base, tag++, 0);
        base[0] = {3'b0, 13'd512, 3'b0, 13'd512};
        for (int k = 0; k < 6; k++) base[5+2*k] = 32'h0000_1000;
        words = base;
        expected = rule;
        case (rule)
          1: begin
            case (variant)
              0: words[0] = {3'b0, 13'd64, 3'b0, 13'd0};
              1: words[0] = {3'b0, 13'd0, 3'b0, 13'd64};
              2: words[0] = {3'b0, 13'd64, 3'b0, 13'd68};
              3: words[0] = {3'b0, 13'd60, 3'b0, 13'd64};
              4: begin
                words[0]  = {3'b0, 13'd64, 3'b0, 13'd4104};
                words[18] = 32'h0;
              end
              5: words[0] = {3'b0, 13'd4360, 3'b0, 13'd64};
              // Above the picture limit even with a tile
              6: wide_picture(words, 8200, 64, 0, 60);
              // Reason 1 comes before 13 for the whole-picture tile
              default: wide_picture(words, 8192, 4352, 0, 0);
            endcase
          end
          2: begin
            words[1][0] = 1'b1;
            if (TenBit) expected = 0;
          end
          3: begin
            case (variant % 6)
              0: words[4] = words[4] + 32'h20;
              1: words[11] = 32'h0000_1001;
              2: words[15] = words[15] + 32'h8;
              3: begin
                words[1][3] = 1'b1;
                words[12]   = words[12] + 32'h4;
              end
              4: begin
                words[1][2:1] = 2'd2;
                words[8] = words[8] + 32'h10;
                if (!Large) expected = 5;
              end
              default: begin
                words[12] = words[12] + 32'h4;
                expected  = 0;
              end
            endcase
          end
          4: begin
            case (variant % 6)
              0: words[5] = 32'h0000_0040;
              1: begin
                words[1][0] = TenBit;
                words[5] = TenBit ? 32'h0000_0200 : 32'h0000_01C0;
              end
              2: words[7] = 32'h0000_01C0;
              3: begin
                words[0]  = {3'b0, 13'd64, 3'b0, 13'd4096};
                words[5]  = 32'h0000_1000;
                words[7]  = 32'h0000_1000;
                words[9]  = 32'h0000_1000;
                words[11] = 32'h0000_0000;
              end
              4: words[15] = 32'h0000_01C0;
              default: begin
                words[1][3] = 1'b1;
                words[13]   = 32'h0000_01C0;
              end
            endcase
          end
          5: begin
            case (variant % 3)
              0: words[1][2:1] = 2'd0;
              1: words[1][2:1] = 2'd3;
              default: begin
                words[1][2:1] = 2'd2;
                if (Large) expected = 0;
              end
            endcase
          end
          6: begin
            case (variant % 4)
              0: words[2][7:0] = 8'd0;
              1: words[2][7:0] = 8'(RangeX + 1);
              2: words[2][23:16] = 8'd0;
              default: words[2][23:16] = 8'(RangeY + 1);
            endcase
          end
          7: words[3] = 32'hFFF0_0000;
          8: begin
            words[1][11:8] = 4'(8 + variant);
            case (variant)
              0: write_step(8, 0, 32'h0, 32'h0);
              1: write_step(9, 0, 32'h0000_0038, 32'h0);
              2: write_step(10, 0, 32'h0000_001C, 32'h0);
              3: write_step(11, 0, 32'h0000_0015, 32'h0);
              4: write_step(12, 0, {24'h0, 8'h18}, {8'h0, 8'd0, 8'd0, 8'(RangeX + 1)});
              5: write_step(13, 0, {24'h0, 8'h18}, {8'h0, 8'd0, 8'(RangeY + 1), 8'd0});
              6: write_step(14, 0, {24'h0, 8'h18}, {8'h0, 8'd5, 8'd4, 8'd6});
              default: begin
                for (int s = 0; s < 8; s++)
                write_step(15, s, 32'h0000_0010, {8'h0, 8'd1, 8'd2, 8'd2});
              end
            endcase
          end
          11: begin
            words[18] = {8'b0, 8'd0, 9'b0, 7'd8};
            case (variant)
              1: words[18][23:16] = 8'd1;
              2: words[18][6:0] = 7'd127;
              // The last column of the widest picture, at the largest size
              3: begin
                wide_picture(words, 8192, 4352, 127, 0);
                expected = 0;
              end
              4: begin
                words[0]  = {3'b0, 13'd64, 3'b0, 13'd8};
                words[18] = {8'b0, 8'd0, 9'b0, 7'd1};
              end
              // Reasons 7 and 10 come first
              5: begin
                words[3] = 32'h0;
                expected = 7;
              end
              6: begin
                words[17][1:0] = 2'd2;
                expected = 10;
              end
              // Reason 11 comes before 12 and 13
              7: words[18] = {8'b0, 8'd200, 9'b0, 7'd9};
              default: ;
            endcase
          end
          12: begin
            case (variant)
              0: words[18] = {8'b0, 8'd9, 9'b0, 7'd0};
              1: words[18] = {8'b0, 8'd2, 9'b0, 7'd7};
              2: begin
                words[18] = {8'b0, 8'd1, 9'b0, 7'd7};
                expected  = 0;
              end
              3: begin
                words[18] = {8'b0, 8'd8, 9'b0, 7'd0};
                expected  = 0;
              end
              4: wide_picture(words, 8192, 128, 100, 29);
              // Reason 12 comes before 13
              5: wide_picture(words, 8192, 128, 64, 100);
              6: words[18] = {8'b0, 8'd255, 9'b0, 7'd0};
              // Reason 6 comes first
              default: begin
                words[18] = {8'b0, 8'd9, 9'b0, 7'd0};
                words[2][7:0] = 8'd0;
                expected = 6;
              end
            endcase
          end
          13: begin
            case (variant)
              0: wide_picture(words, 8192, 64, 0, 65);
              1: wide_picture(words, 8192, 64, 63, 0);
              2: begin
                wide_picture(words, 8192, 64, 64, 0);
                expected = 0;
              end
              3: begin
                wide_picture(words, 8192, 64, 0, 64);
                expected = 0;
              end
              4: wide_picture(words, 4160, 64, 0, 65);
              5: begin
                wide_picture(words, 4160, 64, 1, 0);
                expected = 0;
              end
              // Reason 1 comes first for the whole-picture tile
              6: begin
                wide_picture(words, 8192, 64, 0, 0);
                expected = 1;
              end
              default: begin
                wide_picture(words, 7680, 4320, 60, 0);
                expected = 0;
              end
            endcase
          end
          10: begin
            words[17][1:0] = 2'(2 + variant % 2);
            if (variant >= 6) words[17][1:0] = 2'(variant % 2);
            if (variant == 6) expected = 0;
            if (variant == 7) expected = 0;
            // Reason 9 comes first
            if (variant == 5) begin
              words[1][6] = 1'b1;
              expected = 9;
            end
          end
          default: begin
            case (variant % 3)
              0: words[1][5] = 1'b1;
              1: begin
                words[1][6]   = 1'b1;
                words[1][2:1] = Large ? 2'd2 : 2'd1;
              end
              default: words[1][6] = 1'b1;
            endcase
            if (Large && variant % 3 != 2) expected = 0;
          end
        endcase
        check(ref_reason(words) == expected, $sformatf(
              "rule %0d variant %0d: reference gives %0d, test meant %0d",
              rule,
              variant,
              ref_reason(
                  words
              ),
              expected
              ));
        push_and_judge(words, ref_reason(words), 1'b1);
      end
    end

    // Steps after the first last flag are not checked, and prior best is legal after step 1
    write_step(9, 0, 32'h0000_0010, {8'h0, 8'd0, 8'd4, 8'd4});
    write_step(9, 1, 32'hFF00_00DC, {8'hFF, 8'd0, 8'd2, 8'd2});
    write_step(9, 2, 32'h0000_0007, 32'hFFFF_FFFF);
    valid_job(words, tag++, 9);
    push_and_judge(words, ref_reason(words), 1'b1);
    check(ref_reason(words) == 0, "prior best in step 2 judged illegal by the reference");
  endtask

  // Each stride at its minimum is legal and one alignment step below is not. At a width of 4096
  // every minimum is a multiple of 64: rows of 4096 bytes, 64 QP bytes and 256 field entries.
  task automatic test_stride_limits();
    logic [31:0] words[StageWords];
    int minimum[6];
    int expected;
    bit checked;
    minimum = '{4096, 4096, 4096, 64, 4096, 4096};

    for (int k = 0; k < 6; k++) begin
      for (int below = 0; below < 2; below++) begin
        valid_job(words, 400 + 2 * k + below, 0);
        words[0][12:0] = 13'd4096;
        words[1][3] = 1'b1;
        words[1][2:1] = Large ? 2'd2 : 2'd1;
        for (int s = 0; s < 6; s++) words[5+2*s] = 32'h0000_2000;
        words[5+2*k] = minimum[k] - 64 * below;
        checked = !(k == 2 && !Large);
        expected = (below && checked) ? 4 : 0;
        check(ref_reason(words) == expected, $sformatf(
              "stride %0d at %0d: reference gives %0d, test meant %0d",
              k,
              words[5+2*k],
              ref_reason(
                  words
              ),
              expected
              ));
        push_and_judge(words, ref_reason(words), 1'b1);
      end
    end
  endtask

  // Random jobs against the reference rules
  task automatic test_validation_random(input int count);
    logic [31:0] words[StageWords];
    for (int n = 0; n < count; n++) begin
      int prog;
      prog = $urandom_range(0, 15);
      if ($urandom_range(0, 3) == 0) begin
        for (int s = 0; s < 8; s++) begin
          logic [31:0] low;
          logic [31:0] high;
          low = $urandom();
          high = $urandom();
          low[5:4] = ($urandom_range(0, 7) == 0) ? 2'($urandom()) : 2'($urandom_range(1, 2));
          low[2:0] = ($urandom_range(0, 7) == 0) ? 3'($urandom()) : 3'($urandom_range(0, 4));
          low[3] = $urandom_range(0, 3) == 0;
          high[7:0] = 8'($urandom_range(0, RangeX + 2));
          high[15:8] = 8'($urandom_range(0, RangeY + 2));
          high[23:16] = 8'($urandom_range(0, 8));
          write_step(prog, s, low, high);
        end
      end
      valid_job(words, 1000 + n, prog);
      for (int k = 0; k < 4; k++) begin
        int field;
        field = $urandom_range(0, StageWords - 1);
        case ($urandom_range(
            0, 5
        ))
          0: words[field] = $urandom();
          1: words[field] = words[field] ^ (32'h1 << $urandom_range(0, 31));
          2: if (field >= 4) words[field] = 64 * $urandom_range(0, 64);
          default: ;
        endcase
      end
      words[1][31:16] = 16'(1000 + n);
      push_and_judge(words, ref_reason(words), 1'b1);
    end
  endtask

  // Queue of four, overflow and order
  task automatic test_queue();
    logic [31:0] words[StageWords];
    logic [31:0] data;
    bit slverr;
    int first_tag;

    for (int p = 0; p < NumPrograms; p++) simple_program(p);
    clear_int();
    start_tags.delete();
    first_tag = 200;
    valid_job(words, first_tag, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    wait_cycles(40);
    check(busy && start_tags.size() == 1, "first job did not start");

    for (int n = 1; n <= 4; n++) begin
      words[1][31:16] = 16'(first_tag + n);
      write_reg(RegStage + 12'h004, words[1], 1'b0);
      write_reg(RegPush, 32'h0, 1'b0);
      read_reg(RegStatus, data);
      check(data[4:2] == 3'(n) && data[5] == (n == 4), $sformatf(
            "STATUS 0x%08x after %0d pushes", data, n));
    end
    words[1][31:16] = 16'(first_tag + 5);
    write_reg(RegStage + 12'h004, words[1], 1'b0);
    apb(RegPush, 1'b1, 32'h0, data, slverr);
    check(slverr, "push to a full queue accepted");
    read_reg(RegStatus, data);
    check(data[4:2] == 3'd4 && data[5], "queue count changed by a refused push");
    read_reg(RegIntStatus, data);
    check(data[IntOverflow], "overflow bit not set");

    // Jobs leave in push order
    for (int n = 1; n <= 4; n++) begin
      pulse(job_end);
      wait_cycles(30);
      check(start_tags.size() == n + 1 && start_tags[n] == 16'(first_tag + n), $sformatf(
            "job %0d started out of order", n));
      read_reg(RegStatus, data);
      check(data[4:2] == 3'(4 - n), $sformatf("queue count %0d after %0d starts", data[4:2], n));
    end
    pulse(job_end);
    wait_cycles(40);
    check(start_tags.size() == 5 && !busy, "a refused push ran");
    expect_reg(RegStatus, 32'h0);
  endtask

  // A push meets a job leaving the full queue: the count at the start of the cycle decides
  task automatic test_push_race();
    logic [31:0] words[StageWords];
    logic [31:0] data;
    bit slverr;
    bit met;
    met = 0;
    for (int delay = 1; delay <= 6; delay++) begin
      longint pop_cycle;
      longint access_cycle;
      int starts_before;
      bit expect_refused;

      clear_int();
      valid_job(words, 300 + delay, 0);
      write_stage(words);
      write_reg(RegPush, 32'h0, 1'b0);
      wait_cycles(40);
      for (int n = 1; n <= 4; n++) write_reg(RegPush, 32'h0, 1'b0);
      wait_cycles(30);
      read_reg(RegStatus, data);
      check(data[5], "queue not full before the race");

      // End the running job so that the next start lands near the push
      starts_before = starts;
      fork
        begin
          wait_cycles(delay);
          job_end = 1'b1;
          @(negedge clk);
          job_end = 1'b0;
        end
        begin
          wait_cycles(3);
          apb(RegPush, 1'b1, 32'h0, data, slverr);
          access_cycle = cycle;
        end
        begin
          @(posedge clk iff starts != starts_before);
          pop_cycle = cycle - 2;
        end
      join
      expect_refused = pop_cycle >= access_cycle;
      if (pop_cycle == access_cycle) met = 1;
      check(slverr == expect_refused, $sformatf(
            "push at cycle %0d, pop at %0d: PSLVERR %0d", access_cycle, pop_cycle, slverr));
      read_reg(RegStatus, data);
      check(data[4:2] == (expect_refused ? 3'd3 : 3'd4), $sformatf(
            "queue count %0d after the race", data[4:2]));
      read_reg(RegIntStatus, data);
      check(data[IntOverflow] == expect_refused, "overflow bit after the race");
      while (busy || data[4:2] != 0) begin
        pulse(job_end);
        wait_cycles(30);
        read_reg(RegStatus, data);
      end
    end
    check(met, "no push met a job start in the same cycle");
  endtask

  // Table writes only while idle with an empty queue
  task automatic test_tables_busy();
    logic [31:0] words[StageWords];
    simple_program(0);
    write_reg(RegLambda + 12'h010, 32'h0000_1234, 1'b0);
    lambda_model[4] = 16'h1234;
    valid_job(words, 400, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);

    // Queue not empty while the head is validated
    write_reg(RegLambda + 12'h010, 32'h0000_5678, 1'b1);
    write_reg(RegStep + 12'h004, 32'h0000_5678, 1'b1);
    wait_cycles(40);
    check(busy, "job did not start");

    // Running
    write_reg(RegLambda + 12'h010, 32'h0000_9ABC, 1'b1);
    write_reg(RegStep + 12'h000, 32'h0000_0000, 1'b1);
    write_reg(RegStep + 12'h3FC, 32'h0000_0000, 1'b1);
    expect_reg(RegLambda + 12'h010, 32'h0000_1234);
    expect_reg(RegStep + 12'h000, step_model[0] & step_fields(0));
    expect_reg(RegStep + 12'h004, step_model[1] & step_fields(1));
    expect_reg(RegStep + 12'h3FC, step_model[255] & step_fields(255));
    pulse(job_end);
    wait_cycles(2);
    write_reg(RegLambda + 12'h010, 32'h0000_0042, 1'b0);
    expect_reg(RegLambda + 12'h010, 32'h0000_0042);
    lambda_model[4] = 16'h0042;
  endtask

  // Write-one-to-clear, with a new event winning over a clear in the same cycle
  task automatic test_w1c();
    logic [31:0] data;
    bit slverr;
    clear_int();
    pulse(wr_err);
    pulse(marked);
    expect_reg(RegIntStatus, 32'h0000_000C);

    // Clear one bit, the other stays
    write_reg(RegIntStatus, 32'h0000_0008, 1'b0);
    expect_reg(RegIntStatus, 32'h0000_0004);

    // Clear and event in one cycle
    fork
      apb(RegIntStatus, 1'b1, 32'h0000_003F, data, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        wr_err = 1'b1;
        @(negedge clk);
        wr_err = 1'b0;
      end
    join
    expect_reg(RegIntStatus, 32'h0000_0008);

    // Event one cycle before the clear is cleared
    fork
      apb(RegIntStatus, 1'b1, 32'h0000_003F, data, slverr);
      begin
        @(negedge clk);
        marked = 1'b1;
        @(negedge clk);
        marked = 1'b0;
      end
    join
    expect_reg(RegIntStatus, 32'h0000_0000);

    // Writing zeros clears nothing
    pulse(wr_err);
    write_reg(RegIntStatus, 32'h0000_0000, 1'b0);
    expect_reg(RegIntStatus, 32'h0000_0008);
    clear_int();
  endtask

  // Level interrupt from the enabled status bits
  task automatic test_irq();
    clear_int();
    write_reg(RegIntEnable, 32'h0000_0008, 1'b0);
    wait_cycles(2);
    check(!irq, "irq with no status");
    pulse(marked);
    wait_cycles(2);
    check(!irq, "irq from a disabled bit");
    pulse(wr_err);
    wait_cycles(2);
    check(irq, "no irq from an enabled bit");
    write_reg(RegIntEnable, 32'h0000_0000, 1'b0);
    wait_cycles(2);
    check(!irq, "irq after disable");
    write_reg(RegIntEnable, 32'h0000_0004, 1'b0);
    wait_cycles(2);
    check(irq, "no irq after enable of a set bit");
    clear_int();
    wait_cycles(2);
    check(!irq, "irq after clear");
    write_reg(RegIntEnable, 32'h0, 1'b0);
  endtask

  // Abort with the tag rule, against a stub of the drain
  task automatic test_abort();
    logic [31:0] words[StageWords];
    logic [31:0] data;
    bit slverr;
    int aborts_before;
    int starts_before;

    simple_program(0);
    clear_int();

    // No job running
    aborts_before = aborts;
    write_reg(RegAbort, 32'h0001_1234, 1'b0);
    expect_reg(RegAbortInfo, 32'h0000_1234);
    read_reg(RegIntStatus, data);
    check(data[IntAbortDone] && aborts == aborts_before, "abort with no job");
    clear_int();

    // Wrong tag
    valid_job(words, 500, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    wait_cycles(40);
    write_reg(RegAbort, 32'h0000_0501, 1'b0);
    expect_reg(RegAbortInfo, 32'h0000_0501);
    read_reg(RegStatus, data);
    check(data[0] && !data[1] && aborts == aborts_before, "abort with a wrong tag stopped the job");
    read_reg(RegIntStatus, data);
    check(data[IntAbortDone], "abort-done missing after a wrong tag");
    clear_int();

    // Matching tag, a second abort during the drain is refused
    words[1][31:16] = 16'd501;
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    write_reg(RegAbort, 32'h0000_01F4, 1'b0);
    wait_cycles(2);
    check(aborts == aborts_before + 1, "abort not started");
    read_reg(RegStatus, data);
    check(data[0] && data[1] && data[31:16] == 16'd500, $sformatf("STATUS 0x%08x in the drain", data
          ));
    read_reg(RegIntStatus, data);
    check(!data[IntAbortDone], "abort-done before the drain ended");
    write_reg(RegAbort, 32'h0000_01F4, 1'b1);
    wait_cycles(2);
    check(aborts == aborts_before + 1, "abort during a drain started another");
    pulse(job_end);
    read_reg(RegIntStatus, data);
    check(!data[IntDone], "done interrupt for an aborted job");
    starts_before = starts;
    pulse(abort_done);
    expect_reg(RegAbortInfo, 32'h0001_01F4);
    read_reg(RegIntStatus, data);
    check(data[IntAbortDone] && !data[IntDone], "abort-done after the drain");
    wait_cycles(5);
    check(starts == starts_before + 1 && job.tag == 16'd501, "queued job did not follow the drain");
    clear_int();

    // Abort that meets the end of its job: the job completes
    aborts_before = aborts;
    fork
      apb(RegAbort, 1'b1, 32'h0000_01F5, data, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        job_end = 1'b1;
        @(negedge clk);
        job_end = 1'b0;
      end
    join
    wait_cycles(2);
    check(!slverr && aborts == aborts_before, "abort meeting the job end stopped the job");
    expect_reg(RegAbortInfo, 32'h0000_01F5);
    expect_reg(RegDoneInfo, 32'h0000_01F5);
    read_reg(RegIntStatus, data);
    check(data[IntDone] && data[IntAbortDone], "done and abort-done after the meeting");
    expect_reg(RegStatus, 32'h0);
    clear_int();

    // Abort with the tag of a job in the cycle in which it starts
    valid_job(words, 502, 0);
    write_stage(words);
    aborts_before = aborts;
    write_reg(RegPush, 32'h0, 1'b0);
    @(negedge clk iff dut.u_job.decide);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = RegAbort;
    req.pwrite = 1'b1;
    req.pwdata = 32'h0000_01F6;
    @(negedge clk);
    req.penable = 1'b1;
    check(job_start, "job start not in the access cycle");
    @(posedge clk);
    check(rsp.pready && !rsp.pslverr, "abort at the job start refused");
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    wait_cycles(3);
    check(aborts == aborts_before + 1 && abort_seen_cycle == start_cycle + 2, $sformatf(
          "abort at the job start: %0d aborts, start at %0d, abort at %0d",
          aborts - aborts_before,
          start_cycle,
          abort_seen_cycle
          ));
    read_reg(RegStatus, data);
    check(data[0] && data[1], "no drain after an abort at the job start");
    pulse(abort_done);
    expect_reg(RegAbortInfo, 32'h0001_01F6);
    expect_reg(RegStatus, 32'h0);
    clear_int();
  endtask

  // Marked-CTU count of DONE_INFO, saturating
  task automatic test_done_info();
    logic [31:0] words[StageWords];
    simple_program(0);
    valid_job(words, 600, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    wait_cycles(40);
    repeat (5) pulse(marked);
    pulse(job_end);
    expect_reg(RegDoneInfo, 32'h0005_0258);

    words[1][31:16] = 16'd601;
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    wait_cycles(40);
    @(negedge clk);
    marked = 1'b1;
    repeat (70000) @(negedge clk);
    marked = 1'b0;
    pulse(job_end);
    expect_reg(RegDoneInfo, 32'hFFFF_0259);
    clear_int();
  endtask

  // The write report names its stream even when no error is reported
  localparam err_report_t IdleReport = '{stream: ErrFieldOut, resp: AxiRespOkay, addr: '0};

  // Start edge of the running job: the edge after which busy is first seen high
  longint busy_edge = -1;

  // Push a valid job with this tag while idle, and wait until it runs
  task automatic run_job(input int tag);
    logic [31:0] words[StageWords];
    check(!busy, $sformatf("busy ahead of job %0d", tag));
    valid_job(words, tag, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    for (int n = 0; n < 60 && !busy; n++) @(negedge clk);
    busy_edge = cycle;
    check(busy && job.tag == 16'(tag), $sformatf("job %0d did not start", tag));
  endtask

  // One report of each engine in the same cycle, either of them optional
  task automatic drive_errors(input bit read, input err_report_t read_report, input bit write,
                              input err_report_t write_report);
    @(negedge clk);
    rd_err = read;
    rd_report = read_report;
    wr_err = write;
    wr_report = write_report;
    @(negedge clk);
    rd_err = 1'b0;
    wr_err = 1'b0;
    rd_report = '0;
    wr_report = IdleReport;
  endtask

  function automatic err_report_t random_report(input bit write);
    err_report_t report;
    report.stream = write ? ErrFieldOut : err_stream_e'($urandom_range(0, 4));
    report.resp   = $urandom_range(0, 1) ? AxiRespSlverr : AxiRespDecerr;
    report.addr   = $urandom();
    return report;
  endfunction

  task automatic expect_error(input err_report_t report, input int tag);
    expect_reg(RegErrAddr, report.addr);
    expect_reg(RegErrInfo, {16'(tag), 10'b0, report.resp, 3'(report.stream), 1'b1});
  endtask

  task automatic expect_no_error();
    expect_reg(RegErrAddr, 32'h0);
    expect_reg(RegErrInfo, 32'h0);
  endtask

  // CYCLES and BUDGET_INFO of completed jobs only, and budget stop interrupts
  task automatic test_job_statistics();
    logic [31:0] data;
    logic [31:0] words[StageWords];
    logic [31:0] cycles;
    bit slverr;
    longint done_edge;

    simple_program(0);
    clear_int();

    // Budget stops while the job runs, the last one in the cycle of its end
    read_reg(RegCycles, cycles);
    run_job(800);
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'h0);
    repeat (3) pulse(budget_stop);
    read_reg(RegIntStatus, data);
    check(data == (32'h1 << IntBudgetStop), $sformatf("INT_STATUS 0x%08x after budget stops", data
          ));
    wait_cycles($urandom_range(5, 200));
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'h0);
    @(negedge clk);
    job_end = 1'b1;
    budget_stop = 1'b1;
    @(negedge clk);
    job_end = 1'b0;
    budget_stop = 1'b0;
    done_edge = cycle;
    cycles = 32'(done_edge - busy_edge);
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'd4);
    expect_reg(RegDoneInfo, 32'h0000_0320);

    // A running, an aborted and a rejected job leave the figures alone
    run_job(801);
    pulse(budget_stop);
    wait_cycles(50);
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'd4);
    write_reg(RegAbort, 32'h0000_0321, 1'b0);
    wait_cycles(3);
    pulse(budget_stop);
    pulse(abort_done);
    wait_cycles(2);
    check(!busy, "aborted job still busy");
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'd4);
    valid_job(words, 802, 0);
    words[3] = 32'h0;
    push_and_judge(words, 7, 1'b0);
    expect_reg(RegCycles, cycles);
    expect_reg(RegBudgetInfo, 32'd4);

    // A job of one cycle: its end meets the first cycle in which it runs
    run_job(803);
    job_end = 1'b1;
    @(negedge clk);
    job_end   = 1'b0;
    done_edge = cycle;
    check(done_edge - busy_edge == 1, $sformatf("job of %0d cycles", done_edge - busy_edge));
    expect_reg(RegCycles, 32'd1);
    expect_reg(RegBudgetInfo, 32'h0);

    // Both counts saturate
    run_job(804);
    @(negedge clk);
    budget_stop = 1'b1;
    repeat (70000) @(negedge clk);
    budget_stop = 1'b0;
    dut.u_stats.cycle_count_q = 32'hFFFF_FF00;
    wait_cycles(300);
    pulse(job_end);
    expect_reg(RegCycles, 32'hFFFF_FFFF);
    expect_reg(RegBudgetInfo, 32'h0000_FFFF);

    // Budget stop interrupt: enable, and a clear meeting a new event
    clear_int();
    write_reg(RegIntEnable, 32'h1 << IntBudgetStop, 1'b0);
    pulse(budget_stop);
    wait_cycles(1);
    check(irq, "no irq from a budget stop");
    fork
      apb(RegIntStatus, 1'b1, IntAll, data, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        budget_stop = 1'b1;
        @(negedge clk);
        budget_stop = 1'b0;
      end
    join
    expect_reg(RegIntStatus, 32'h1 << IntBudgetStop);
    clear_int();
    wait_cycles(1);
    check(!irq, "irq after the budget stop was cleared");
    write_reg(RegIntEnable, 32'h0, 1'b0);
  endtask

  // First error response of a job, read preferred in a tie
  task automatic test_error_capture();
    err_report_t first;
    err_report_t other;

    simple_program(0);
    clear_int();

    // Nothing is captured while idle
    drive_errors(1'b1, random_report(1'b0), 1'b1, random_report(1'b1));
    expect_no_error();

    // A write error first, then later errors change nothing, also after the end
    run_job(820);
    expect_no_error();
    wait_cycles($urandom_range(1, 30));
    first = random_report(1'b1);
    drive_errors(1'b0, '0, 1'b1, first);
    expect_error(first, 820);
    drive_errors(1'b1, random_report(1'b0), 1'b0, '0);
    drive_errors(1'b1, random_report(1'b0), 1'b1, random_report(1'b1));
    expect_error(first, 820);
    pulse(job_end);
    expect_error(first, 820);

    // The next start clears both, and a read and a write in one cycle give the read
    run_job(821);
    expect_no_error();
    first = random_report(1'b0);
    other = random_report(1'b1);
    drive_errors(1'b1, first, 1'b1, other);
    expect_error(first, 821);
    pulse(job_end);

    // Errors of the last cycle of a job and of the cycle after it count, later ones do not
    run_job_end_with_error(822, 0);
    run_job_end_with_error(825, 1);
    run_job_end_with_error(826, 2);

    // Errors during an abort drain count and are kept after it
    run_job(823);
    write_reg(RegAbort, 32'h0000_0337, 1'b0);
    wait_cycles(2);
    check(busy, "drain ended early");
    first = random_report($urandom_range(0, 1));
    drive_errors(first.stream != ErrFieldOut, first, first.stream == ErrFieldOut, first);
    pulse(abort_done);
    expect_error(first, 823);
    wait_cycles(5);
    expect_error(first, 823);
    run_job(824);
    expect_no_error();
    pulse(job_end);
    expect_no_error();
    clear_int();
  endtask

  // A write error report that comes this many cycles after the cycle of the job end. The reports
  // come a cycle after their response, so one cycle late still belongs to the job.
  task automatic run_job_end_with_error(input int tag, input int late);
    err_report_t report;
    run_job(tag);
    report = random_report(1'b1);
    @(negedge clk);
    job_end = 1'b1;
    repeat (late) begin
      @(negedge clk);
      job_end = 1'b0;
    end
    wr_err = 1'b1;
    wr_report = report;
    @(negedge clk);
    job_end = 1'b0;
    wr_err = 1'b0;
    wr_report = IdleReport;
    check(!busy, "job did not end");
    if (late <= 1) expect_error(report, tag);
    else expect_no_error();
  endtask

  // Lambda lookup, one cycle per lane
  task automatic test_lambda();
    for (int n = 0; n < 200; n++) begin
      logic [Cfg.Lanes-1:0][5:0] qp;
      @(negedge clk);
      for (int lane = 0; lane < Lanes; lane++) qp[lane] = 6'($urandom_range(0, NumQp - 1));
      lambda_qp = qp;
      @(negedge clk);
      for (int lane = 0; lane < Lanes; lane++) begin
        check(lambda[lane] == lambda_model[qp[lane]], $sformatf(
              "lane %0d lambda of QP %0d", lane, qp[lane]));
      end
    end
  endtask

  // An ABORT write on the edge at which the ports end its job, or on the edge after, finds no
  // running job and the job completes. One edge earlier it stops the job. The lead is the number of
  // edges from the port end to the access edge.
  task automatic test_abort_port_end();
    logic [31:0] data;
    logic [31:0] done_before;
    logic [31:0] cycles_before;
    bit slverr;
    bit second_slverr;
    int aborts_before;
    longint done_edge;

    simple_program(0);
    for (int lead = -1; lead <= 1; lead++) begin
      int tag;
      tag = 901 + lead;
      read_reg(RegDoneInfo, done_before);
      read_reg(RegCycles, cycles_before);
      run_job(tag);
      clear_int();
      aborts_before = aborts;
      done_edge = -1;
      second_slverr = 1'b0;
      fork
        begin
          apb(RegAbort, 1'b1, 32'(tag), data, slverr);
          if (lead == 0) apb(RegAbort, 1'b1, 32'(tag), data, second_slverr);
        end
        if (lead >= 0) begin
          // The access edge follows the second falling edge from here
          repeat (2 - lead) @(negedge clk);
          ports_ended = 1'b1;
          repeat (2) @(negedge clk);
          job_end = 1'b1;
          @(negedge clk);
          job_end = 1'b0;
          ports_ended = 1'b0;
          done_edge = cycle;
        end
      join

      check(!slverr && !second_slverr, $sformatf("abort with lead %0d answered PSLVERR", lead));
      if (lead >= 0) begin
        read_reg(RegIntStatus, data);
        check(data[IntAbortDone], $sformatf("abort-done missing, lead %0d", lead));
        expect_reg(RegAbortInfo, 32'(tag));
        check(aborts == aborts_before, $sformatf("abort with lead %0d stopped the job", lead));
        expect_reg(RegDoneInfo, 32'(tag));
        expect_reg(RegCycles, 32'(done_edge - busy_edge));
        read_reg(RegIntStatus, data);
        check(data[IntDone] && data[IntAbortDone], $sformatf(
              "INT_STATUS 0x%08x after an abort with lead %0d", data, lead));
        expect_reg(RegStatus, 32'h0);
      end else begin
        wait_cycles(2);
        check(aborts == aborts_before + 1, "abort ahead of the port end did not start");
        read_reg(RegStatus, data);
        check(data[0] && data[1], $sformatf("STATUS 0x%08x in the drain", data));
        pulse(abort_done);
        expect_reg(RegAbortInfo, 32'h0001_0000 | 32'(tag));
        read_reg(RegIntStatus, data);
        check(data[IntAbortDone] && !data[IntDone], $sformatf(
              "INT_STATUS 0x%08x after a drain", data));
        expect_reg(RegDoneInfo, done_before);
        expect_reg(RegCycles, cycles_before);
        expect_reg(RegStatus, 32'h0);
      end
    end
    clear_int();
  endtask

  // Resets: access in the first cycle after reset, reset in mid-traffic
  task automatic reset_cycle(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    req   = '0;
    repeat (low_cycles) begin
      @(negedge clk);
      check(!rsp.pready && !irq && !job_start && !abort, "port active in reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    for (int w = 0; w < 256; w++) step_model[w] = '0;
    for (int q = 0; q < NumQp; q++) lambda_model[q] = '0;
    for (int k = 0; k < StageWords; k++) stage_model[k] = '0;
  endtask

  task automatic test_first_access();
    logic [31:0] data;
    logic [31:0] cycles_before;
    bit slverr;
    read_reg(RegCycles, cycles_before);
    reset_cycle(3);

    // Setup phase in the first cycle after the reset rises
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = RegId;
    req.pwrite = 1'b0;
    @(negedge clk);
    @(negedge clk);
    req.penable = 1'b1;
    @(posedge clk);
    check(rsp.pready && !rsp.pslverr && rsp.prdata == 32'h544D_4530, "first access after reset");
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    write_reg(RegStage, 32'h0040_0080, 1'b0);
    expect_reg(RegStage, 32'h0040_0080);

    // A write in the first cycle after reset
    reset_cycle(2);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = RegIntEnable;
    req.pwrite = 1'b1;
    req.pwdata = 32'h15;
    @(negedge clk);
    @(negedge clk);
    req.penable = 1'b1;
    @(posedge clk);
    check(rsp.pready && !rsp.pslverr, "first write after reset");
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    expect_reg(RegIntEnable, 32'h15);
    write_reg(RegIntEnable, 32'h0, 1'b0);

    // A read of a job statistic in the first cycle after reset, which clears it
    check(cycles_before != 0, "no job statistics ahead of the reset");
    reset_cycle(2);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.paddr = RegCycles;
    req.pwrite = 1'b0;
    @(negedge clk);
    @(negedge clk);
    req.penable = 1'b1;
    @(posedge clk);
    check(rsp.pready && !rsp.pslverr && rsp.prdata == 32'h0, "first read of CYCLES after reset");
    req.psel <= 1'b0;
    req.penable <= 1'b0;
    apb(RegId, 1'b0, '0, data, slverr);
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] words[StageWords];
    logic [31:0] data;
    bit slverr;
    int starts_before;

    // Tables, a running job and a queue, then reset in the middle of an access
    for (int p = 0; p < NumPrograms; p++) simple_program(p);
    write_reg(RegLambda, 32'h0000_7777, 1'b0);
    write_reg(RegIntEnable, IntAll, 1'b0);
    valid_job(words, 700, 0);
    write_stage(words);
    write_reg(RegPush, 32'h0, 1'b0);
    write_reg(RegPush, 32'h0, 1'b0);
    write_reg(RegPush, 32'h0, 1'b0);
    wait_cycles(40);
    pulse(marked);
    check(busy && irq, "setup for the reset test");
    fork
      begin
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
      apb(RegStage + 12'h008, 1'b1, 32'h00FF_00FF, data, slverr);
    join_any
    disable fork;
    reset_cycle(4);
    test_reset_values();

    // Nothing survives: an unwritten program rejects the next job
    starts_before = starts;
    valid_job(words, 701, 3);
    check(ref_reason(words) == 8, "reference accepts an unwritten program");
    push_and_judge(words, 8, 1'b0);
    check(starts == starts_before, "job started from a cleared program");
  endtask

  initial begin
    req = '0;
    job_end = 1'b0;
    ports_ended = 1'b0;
    abort_done = 1'b0;
    marked = 1'b0;
    wr_err = 1'b0;
    wr_report = IdleReport;
    rd_err = 1'b0;
    rd_report = '0;
    budget_stop = 1'b0;
    lambda_qp = '0;
    #1 rst_n = 1'b0;
    for (int w = 0; w < 256; w++) step_model[w] = '0;
    for (int q = 0; q < NumQp; q++) lambda_model[q] = '0;
    repeat (3) @(negedge clk);
    check(!rsp.pready, "PREADY high in reset");
    @(posedge clk);
    rst_n <= 1'b1;

    test_reset_values();
    test_access_types();
    test_lambda();
    test_w1c();
    test_irq();
    test_validation();
    test_stride_limits();
    test_validation_random(150);
    test_tables_busy();
    test_queue();
    test_push_race();
    test_abort();
    test_done_info();
    test_job_statistics();
    test_error_capture();
    test_abort_port_end();
    test_first_access();
    test_reset_in_traffic();

    $display("tb_regs %s: %0d checks, %0d errors", Large ? "large" : "small", checks, errors);
    if (errors != 0) $error("tb_regs: FAILED");
    $finish;
  end

  initial begin
    #50ms;
    $error("tb_regs: timeout");
    $finish;
  end

endmodule
