// Job statistics, error capture, JOB_FME and its shadow, the metric reject and the budget-stop
// interrupt

// Stream code of an error response, from its ID and, for ID 0, the buffer its burst reads
function int unsigned error_stream(tme_job job, error_log_t e);
  if (e.write) return ErrFieldOut;
  case (e.id)
    IdSource: begin
      if (e.addr >= job.qp_base && e.addr < job.qp_base + job.ctu_rows() * job.qp_stride) begin
        return ErrQp;
      end
      return ErrSource;
    end
    IdStripL0: return ErrStripL0;
    IdStripL1: return ErrStripL1;
    default: return ErrFieldIn;
  endcase
endfunction

// ERR_ADDR and ERR_INFO of the job from the first error response the memory model logged
// since the log was cleared ahead of the job
function void expected_error(tme_job job, output logic [31:0] addr, output logic [31:0] info);
  addr = 0;
  info = 0;
  if (dram.error_log.size() == 0) return;
  addr = dram.error_log[0].addr;
  info = {16'(job.tag), 10'h0, dram.error_log[0].resp, 3'(error_stream(job, dram.error_log[0])), 1'b1};
endfunction

task check_error_capture(tme_job job, string when);
  logic [31:0] want_addr;
  logic [31:0] want_info;
  logic [31:0] seen;
  expected_error(job, want_addr, want_info);
  apb_read(RegErrInfo, seen);
  if (seen != want_info) begin
    tb_fail($sformatf("%s: ERR_INFO 0x%08h, the first error response gives 0x%08h", when, seen,
                      want_info));
  end
  apb_read(RegErrAddr, seen);
  if (seen != want_addr) begin
    tb_fail($sformatf("%s: ERR_ADDR 0x%08h, the first error response gives 0x%08h", when, seen,
                      want_addr));
  end
  if (want_info[0]) begin
    $display("%s: captured stream %0d response %0d at 0x%08h", when, want_info[3:1],
             want_info[5:4], want_addr);
  end
endtask

// Poll ERR_INFO while the job runs. A value is zero or the job's first error, and once an error
// has been logged a few cycles before the read started, it must be that error.
task watch_error_capture(tme_job job, output int unsigned reads);
  logic [31:0] status;
  reads = 0;
  do apb_read(RegStatus, status); while (!status[0]);
  forever begin
    logic [31:0] seen;
    logic [31:0] want_addr;
    logic [31:0] want_info;
    longint started = bench.cycle;
    bit logged = dram.error_log.size() > 0 && dram.error_log[0].cycle + 4 < started;
    apb_read(RegErrInfo, seen);
    apb_read(RegStatus, status);
    if (!status[0]) break;
    expected_error(job, want_addr, want_info);
    reads++;
    if (logged ? seen != want_info : seen != 0 && seen != want_info) begin
      tb_fail($sformatf("job %0d running: ERR_INFO 0x%08h, expected %s0x%08h", job.tag, seen,
                        logged ? "" : "0 or ", want_info));
    end
    repeat (50) @(bench.tick);
  end
endtask

// Push a job and time it: the cycles of the STATUS reads around its start, and in irq_edge the
// edge on which irq_o rises for its done interrupt
longint irq_edge;

task push_timed(tme_job job, output longint idle_seen, output longint busy_seen);
  logic [31:0] status;
  apb_write(RegIntStatus, 1 << IntDone);
  apb_write(RegIntEnable, 1 << IntDone);
  irq_edge = -1;
  push_job(job);
  idle_seen = bench.cycle;
  forever begin
    apb_read(RegStatus, status);
    if (status[0]) break;
    idle_seen = bench.cycle;
  end
  busy_seen = bench.cycle;
  fork
    begin
      while (!bench.irq) @(bench.tick);
      irq_edge = bench.cycle;
    end
  join_none
endtask

// CYCLES against the testbench's own count. The job starts between the STATUS read that still
// saw the block idle and the one that saw it busy, and irq_o is a registered level, so the done
// edge lies up to two edges before the edge where the testbench sees irq_o high. We allow three
// cycles more each way for the sampling edge of a read and for counting the end edges.
task check_cycles(tme_job job, longint idle_seen, longint busy_seen);
  logic [31:0] cycles;
  longint lo;
  longint hi;
  wait_done(job);
  for (int n = 0; n < 100 && irq_edge < 0; n++) @(bench.tick);
  if (irq_edge < 0) begin
    tb_fail($sformatf("irq_o never rose for the done interrupt of job %0d", job.tag));
    return;
  end
  lo = irq_edge - busy_seen - 3;
  hi = irq_edge - idle_seen + 3;
  apb_read(RegCycles, cycles);
  $display("job %0d: CYCLES %0d, the testbench measures %0d to %0d", job.tag, cycles, lo, hi);
  if (cycles < lo || cycles > hi) begin
    tb_fail($sformatf("CYCLES %0d outside the measured %0d to %0d", cycles, lo, hi));
  end
  apb_write(RegIntEnable, 0);
endtask

task check_budget_info(tme_job job, string when);
  int unsigned stopped = 0;
  logic [31:0] info;
  foreach (job.records[r]) stopped += job.records[r].header.budget_stop != 0;
  apb_read(RegBudgetInfo, info);
  if (stopped != tme_model_budget_count()) begin
    tb_fail($sformatf("%0d records with a budget stop, the model gives %0d", stopped,
                      tme_model_budget_count()));
  end
  if (info != tme_model_budget_count()) begin
    tb_fail($sformatf("%s: BUDGET_INFO 0x%08h, the model counts %0d records with a budget stop",
                      when, info, tme_model_budget_count()));
  end
endtask

// The new registers read zero in the first access after reset, and JOB_FME takes a write there
task stats_first_cycle();
  int unsigned regs[6] = '{RegCycles, RegBudgetInfo, RegErrAddr, RegErrInfo, RegFme,
                           RegShadow + 'h44};
  logic [31:0] data;
  bit slverr;
  foreach (regs[i]) begin
    reset_block(3);
    tme_model_reset();
    apb_access(0, regs[i], '0, data, slverr);
    if (data != 0 || slverr) begin
      tb_fail($sformatf("first read of 0x%03h after reset gave 0x%08h, PSLVERR %0b", regs[i], data,
                        slverr));
    end
  end
  reset_block(3);
  tme_model_reset();
  apb_access(1, RegFme, 32'h0000_1801, data, slverr);
  tme_model_apb_write(RegFme, 32'h0000_1801);
  fme_staged = 32'h0000_1801;
  if (slverr) tb_fail("first write of JOB_FME after reset answered with PSLVERR");
  apb_read_check(RegFme, 32'h0000_1801);
  reset_block(3);
  tme_model_reset();
  apb_access(1, RegErrInfo, 32'h1, data, slverr);
  if (!slverr) tb_fail("first write of ERR_INFO after reset taken without PSLVERR");
  apb_read_check(RegErrInfo, 0);
  apb_read_check(RegFme, 0);
endtask

// Read-only statistics, the JOB_FME mask, and the addresses around them
task stats_access_rules();
  int unsigned read_only[4] = '{RegCycles, RegBudgetInfo, RegErrAddr, RegErrInfo};
  int unsigned unmapped[4] = '{'h038, 'h03C, 'h08C, 'h10C};
  logic [31:0] data;
  foreach (read_only[i]) begin
    apb_write(read_only[i], 32'hFFFF_FFFF, 1);
    apb_read_check(read_only[i], 0);
  end
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], 32'h1, 1);
    apb_read(unmapped[i], data, 1);
    if (data != 0) tb_fail($sformatf("unmapped 0x%03h read 0x%08h", unmapped[i], data));
  end
  apb_write(RegFme, 32'hFFFF_FFFF);
  apb_read_check(RegFme, 32'h0000_FF03);
  apb_write(RegShadow + 'h44, 32'h1, 1);
  apb_read_check(RegShadow + 'h44, 0);
  apb_write(RegFme, 0);
endtask

// Reason 10 for metrics 2 and 3, after every earlier reason
task stats_metric_reject();
  logic [31:0] status;
  for (int n = 0; n < 4; n++) begin
    tme_job job = new_job(128, 64);
    job.expect_reject = 1;
    job.metric = 2 + n % 2;
    job.clip = 8;
    job.expect_reason = RejMetric;
    if (n == 2) begin
      job.bi = 1;
      job.expect_reason = RejFeature;
    end
    if (n == 3) begin
      job.budget = 0;
      job.expect_reason = RejBudget;
    end
    push_job(job);
    finish_job(job);
    apb_read(RegIntStatus, status);
    if (!status[IntRejected]) tb_fail($sformatf("INT_STATUS.rejected not set for job %0d", job.tag));
    apb_write(RegIntStatus, 1 << IntRejected);
  end
  apb_write(RegFme, 0);
endtask

// CYCLES and BUDGET_INFO of a job whose every CTU stops at the budget, then of one that never
// stops, then of an aborted and a rejected job, which leave both alone
task stats_budget_and_cycles();
  tme_job job;
  logic [31:0] status;
  logic [31:0] last_cycles;
  logic [31:0] last_budget;
  longint idle_seen;
  longint busy_seen;
  write_program(0, program_two_step());

  // Every CTU stops, with the shadow of JOB_FME read while it runs
  job = new_job(256, 128);
  job.budget = 37;
  job.refine = 1;
  job.metric = 1;
  job.clip = 24;
  fill_moving(job);
  apb_write(RegIntStatus, 1 << IntBudgetStop);
  push_timed(job, idle_seen, busy_seen);
  apb_read_check(RegShadow + 'h44, job.fme_word());
  apb_read_check(RegShadow + 'h04, job.ctrl_word());
  apb_read_check(RegShadow + 'h40, {16'(job.tscale[1]), 16'(job.tscale[0])});
  apb_read_check(RegCycles, 0);
  apb_read_check(RegBudgetInfo, 0);
  apb_read(RegStatus, status);
  if (!status[0]) tb_fail("the job ended before its running values were read");
  check_cycles(job, idle_seen, busy_seen);
  finish_job(job);
  check_budget_info(job, "after a job that always stops");
  if (tme_model_budget_count() != int'(job.ctus())) begin
    tb_fail($sformatf("%0d of %0d CTUs stopped at a budget of 37", tme_model_budget_count(),
                      job.ctus()));
  end
  apb_read_check(RegShadow + 'h44, 0);
  apb_read(RegIntStatus, status);
  if (!status[IntBudgetStop]) tb_fail("INT_STATUS.budget-stop not set after budget stops");
  apb_write(RegIntEnable, 1 << IntBudgetStop);
  repeat (3) @(bench.tick);
  if (!bench.irq) tb_fail("irq_o low with INT_STATUS.budget-stop set and enabled");
  apb_write(RegIntStatus, 1 << IntBudgetStop);
  repeat (3) @(bench.tick);
  if (bench.irq) tb_fail("irq_o high after INT_STATUS.budget-stop was cleared");
  apb_write(RegIntEnable, 0);
  apb_read(RegCycles, last_cycles);
  apb_read(RegBudgetInfo, last_budget);

  // No stop: the previous figures hold while it runs
  job = new_job(192, 128);
  job.metric = 0;
  job.clip = 0;
  fill_moving(job);
  push_timed(job, idle_seen, busy_seen);
  apb_read_check(RegCycles, last_cycles);
  apb_read_check(RegBudgetInfo, last_budget);
  apb_read_check(RegShadow + 'h44, 0);
  check_cycles(job, idle_seen, busy_seen);
  finish_job(job);
  check_budget_info(job, "after a job without stops");
  apb_read(RegIntStatus, status);
  if (status[IntBudgetStop]) tb_fail("INT_STATUS.budget-stop set by a job without stops");
  apb_read(RegCycles, last_cycles);
  apb_read(RegBudgetInfo, last_budget);

  // Aborted with budget stops, then rejected
  dram_plain(150);
  job = new_job(320, 128);
  job.budget = 37;
  fill_moving(job);
  push_job(job);
  while (job.records.size() < 2) @(bench.tick);
  abort_write(job.tag);
  job.aborted = 1;
  wait_abort_done(job.tag, 1);
  finish_job(job);
  apb_read_check(RegCycles, last_cycles);
  apb_read_check(RegBudgetInfo, last_budget);
  job = new_job(128, 64);
  job.expect_reject = 1;
  job.metric = 3;
  job.expect_reason = RejMetric;
  push_job(job);
  finish_job(job);
  apb_read_check(RegCycles, last_cycles);
  apb_read_check(RegBudgetInfo, last_budget);
  apb_write(RegFme, 0);
  apb_write(RegIntStatus, 32'h7F);
  dram_plain(16);
endtask

// The first error of each stream, read while the job runs and after it ends
task stats_error_capture();
  string names[6] = '{"source", "QP map", "L0 strip", "L1 strip", "field read", "field write"};
  tme_job job;
  int unsigned reads;
  longint abort_cycle;
  for (int stream = 0; stream < 6; stream++) begin
    int unsigned lo;
    logic [1:0] resp = stream % 2 ? AxiRespDecerr : AxiRespSlverr;
    if (stream == ErrStripL1 && TbCfg.Lanes < 2) continue;
    job = new_job(256, 128);
    fill_moving(job);
    case (stream)
      ErrSource: lo = job.src_base + 70 * job.src_stride + 64 * 2;
      ErrQp: lo = job.qp_base + job.qp_stride + 1;
      ErrStripL0: lo = job.ref_base[0] + 40 * job.ref_stride[0] + 64 * 3;
      ErrStripL1: begin
        add_second_reference(job);
        lo = job.ref_base[1] + 90 * job.ref_stride[1] + 64;
      end
      ErrFieldIn: begin
        job.temporal = 1;
        job.fin_stride = job.fout_stride;
        job.fin_base =
            layout.alloc($sformatf("field in %0d", job.tag), job.block_rows() * job.fin_stride);
        for (int unsigned a = 0; a < job.block_rows() * job.fin_stride; a += 16) begin
          tb_mem_write64(job.fin_base + a, 64'h0004_0008);
          tb_mem_write64(job.fin_base + a + 8, 64'h1);
        end
        lo = job.fin_base + 5 * job.fin_stride + 16 * 6;
      end
      default: lo = job.fout_base + 6 * job.fout_stride + 16;
    endcase
    if (stream == ErrFieldOut) dram.write_error_ranges.push_back('{lo, lo + 1, resp});
    else add_read_error(lo, lo + 1, resp);
    dram.error_log.delete();
    dram_plain(40);
    push_job(job);
    watch_error_capture(job, reads);
    finish_job(job);
    $display("%s: ERR_INFO read %0d times while the job ran", names[stream], reads);
    if (dram.error_log.size() == 0) tb_fail($sformatf("no %s error response was seen", names[stream]));
    check_error_capture(job, $sformatf("after the %s error", names[stream]));
    dram.error_ranges.delete();
    dram.write_error_ranges.delete();
    tme_model_error_clear();
  end

  // The last capture stays until the next job starts, which clears it
  job = new_job(192, 64);
  fill_moving(job);
  dram.error_log.delete();
  push_job(job);
  watch_error_capture(job, reads);
  finish_job(job);
  check_error_capture(job, "after a job without errors");

  // An abort keeps the capture
  job = new_job(320, 128);
  fill_moving(job);
  add_read_error(job.src_base + 3 * job.src_stride, job.src_base + 3 * job.src_stride + 1);
  dram.error_log.delete();
  dram_plain(150);
  push_job(job);
  while (job.records.size() < 1) @(bench.tick);
  abort_write(job.tag);
  job.aborted = 1;
  wait_abort_done(job.tag, 1);
  finish_job(job);
  check_error_capture(job, "after an abort");
  dram.error_ranges.delete();
  tme_model_error_clear();

  // An error response that arrives while an abort drains counts
  job = new_job(320, 128);
  fill_moving(job);
  dram.error_log.delete();
  dram_plain(40);
  dram.arm_timed_error(IdStripL0, 20, AxiRespSlverr, 1500);
  push_job(job);
  while (dram.timed_fired.size() == 0) @(bench.tick);
  abort_write(job.tag);
  abort_cycle = bench.cycle;
  job.aborted = 1;
  wait_abort_done(job.tag, 1);
  if (dram.error_log.size() == 0) begin
    tb_fail("no error response arrived before abort-done");
  end else if (dram.error_log[0].id != IdStripL0 || dram.error_log[0].cycle <= abort_cycle) begin
    tb_fail($sformatf("the first error response came on ID %0d at cycle %0d, the abort at %0d",
                      dram.error_log[0].id, dram.error_log[0].cycle, abort_cycle));
  end
  finish_job(job);
  check_error_capture(job, "after an error response in the abort drain");
  dram_plain(16);
endtask

task test_register_extras();
  stats_first_cycle();
  write_lambda_table();
  write_program(0, program_small());
  stats_access_rules();
  stats_metric_reject();
  stats_budget_and_cycles();
  stats_error_capture();
endtask
