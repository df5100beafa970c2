// An abort against a job whose last record beat and last B come on different edges

// A job for the sweep. The budget and a source error vary, so that BUDGET_INFO and the marked
// count of DONE_INFO differ from one job to the next.
function tme_job end_job(int unsigned width, int unsigned height);
  tme_job job = new_job(width, height);
  job.budget = rng.chance(50) ? 40 : 200_000;
  fill_moving(job);
  if (rng.chance(30)) begin
    int unsigned addr = job.src_base + 20 * job.src_stride + 64 * rng.below(job.ctu_cols());
    add_read_error(addr, addr + 1);
  end
  return job;
endfunction

// The last beat is taken gap edges after the last B (before it when gap is negative), and the
// job ends on the later of the two, E. The ABORT write completes offset edges after E. Before E
// it stops the job, and from E on it stops nothing. A queued job next waits behind.
task abort_ends_apart(tme_job job, int gap, int offset, tme_job next = null);
  logic [31:0] status;
  logic [31:0] end_status;
  logic [31:0] done_before;
  logic [31:0] cycles_before;
  logic [31:0] budget_before;
  logic [31:0] done_info;
  logic [31:0] cycles;
  logic [31:0] budget_info;
  longint idle_cycle;
  longint busy_cycle;
  longint end_cycle;
  longint beat_cycle;
  longint b_cycle;
  longint abort_cycle;
  longint irq_cycle = -1;
  int unsigned received = sink.records_received;
  int unsigned last_b;
  int apart = gap < 0 ? -gap : gap;
  bit stops = offset < 0;
  string name = $sformatf("%0d CTUs, %s %0d first, abort at E%s%0d%s", job.ctus(),
                          gap < 0 ? "beat" : "B", apart, offset < 0 ? "" : "+", offset,
                          next != null ? ", job queued" : "");

  // irq_o times done of a job that completes, and abort-done of one that is stopped
  apb_write(RegIntStatus, 32'h7F);
  apb_write(RegIntEnable, 1 << (stops ? IntAbortDone : IntDone));
  apb_read(RegDoneInfo, done_before);
  apb_read(RegCycles, cycles_before);
  apb_read(RegBudgetInfo, budget_before);
  hold_job_end(job);
  last_b = dram.b_hold_index;
  push_job(job);
  wait_busy(job, idle_cycle, busy_cycle);
  if (next != null) push_job(next);

  // Both ends wait
  for (int n = 0; sink.held_cycle == 0 || dram.b_held_cycle == 0; n++) begin
    if (n == 400_000) begin
      tb_fail($sformatf("%s: the last beat (edge %0d) and the last B (edge %0d) never both waited",
                        name, sink.held_cycle, dram.b_held_cycle));
      release_job_end();
      job.aborted = 1;
      finish_job(next != null ? next : job);
      return;
    end
    arm_last_beat(job, received);
    @(bench.tick);
  end
  if (!sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));

  // E is placed far enough ahead for the earlier end and the ABORT write. The sink turns
  // always ready, so that the held beat is taken on its edge exactly.
  sink.ready_pct = 100;
  end_cycle = bench.cycle + 6 + (apart > -offset ? apart : -offset);
  beat_cycle = gap < 0 ? end_cycle - apart : end_cycle;
  b_cycle = gap < 0 ? end_cycle : end_cycle - apart;
  sink.release_cycle = beat_cycle;
  dram.b_release_cycle = b_cycle;
  fork
    while (bench.cycle <= end_cycle + 8) begin
      @(bench.tick);
      if (bench.irq && irq_cycle < 0) irq_cycle = bench.cycle;
    end
  join_none
  while (bench.cycle + 3 < end_cycle + offset) @(bench.tick);
  abort_write(job.tag);
  abort_cycle = access_cycle;

  // Straight after the write: a drain while E is still ahead, or abort-done and done from E on
  if (stops && offset <= -6) begin
    @(bench.tick);
    apb_read(RegStatus, status);
    if (status[1:0] != 2'b11 || status[31:16] != job.tag) begin
      tb_fail($sformatf("%s: STATUS 0x%08h at E%0d, expected the job draining", name, status,
                        access_cycle - end_cycle));
    end
  end
  if (!stops) begin
    @(bench.tick);
    apb_read(RegIntStatus, end_status);
    if ((end_status & 32'h3B) != ((1 << IntDone) | (1 << IntAbortDone))) begin
      tb_fail($sformatf("%s: INT_STATUS 0x%08h read at E+%0d, expected done and abort-done",
                        name, end_status, access_cycle - end_cycle));
    end
    apb_read_check(RegAbortInfo, {16'h0, 16'(job.tag)});
    apb_read(RegDoneInfo, done_info);
    apb_read(RegCycles, cycles);
    apb_read(RegBudgetInfo, budget_info);
  end

  // The edges at the ports
  for (int n = 0; job.records.size() < job.ctus() || dram.b_cycles.size() <= last_b ||
       bench.cycle <= end_cycle + 8; n++) begin
    if (n == 20_000) begin
      tb_fail($sformatf("%s: %0d of %0d records and %0d of %0d B responses by edge %0d", name,
                        job.records.size(), job.ctus(), dram.b_cycles.size(), last_b + 1,
                        bench.cycle));
      break;
    end
    @(bench.tick);
  end
  release_job_end();
  if (job.records.size() == 0 || job.records[$].last_cycle != beat_cycle ||
      dram.b_cycles.size() <= last_b || dram.b_cycles[last_b] != b_cycle ||
      abort_cycle != end_cycle + offset) begin
    tb_fail($sformatf({"%s: last beat on edge %0d, last B on %0d and ABORT on %0d, ",
                       "meant %0d, %0d and %0d"},
                      name, job.records.size() ? job.records[$].last_cycle : -1,
                      dram.b_cycles.size() > last_b ? dram.b_cycles[last_b] : -1, abort_cycle,
                      beat_cycle, b_cycle, end_cycle + offset));
  end

  if (stops) begin
    // Drained, and nothing of a completed job
    job.aborted = 1;
    wait_abort_done(job.tag, 1);
    apb_read(RegIntStatus, status);
    if (status[IntDone]) tb_fail($sformatf("%s: done raised for an aborted job", name));
    if (irq_cycle >= 0 && irq_cycle <= end_cycle) begin
      tb_fail($sformatf("%s: irq_o for abort-done high on E%0d, before the drain could end",
                        name, irq_cycle - end_cycle));
    end
    apb_read_check(RegDoneInfo, done_before);
    apb_read_check(RegCycles, cycles_before);
    apb_read_check(RegBudgetInfo, budget_before);
    finish_job(job);
  end else begin
    // Completed as any job, on E and not on the earlier end
    if (done_info[15:0] != job.tag) begin
      tb_fail($sformatf("%s: DONE_INFO 0x%08h does not name job %0d", name, done_info, job.tag));
      job.aborted = 1;
    end
    if (cycles < end_cycle - busy_cycle + 1 || cycles > end_cycle + 3 - idle_cycle) begin
      tb_fail($sformatf("%s: CYCLES %0d, the ports give %0d to %0d", name, cycles,
                        end_cycle - busy_cycle + 1, end_cycle + 3 - idle_cycle));
    end
    if (irq_cycle < 0) begin
      tb_fail($sformatf("%s: irq_o low up to E+8 with done enabled", name));
    end else if (irq_cycle <= end_cycle || irq_cycle > end_cycle + 3) begin
      tb_fail($sformatf("%s: irq_o for done first seen high on E%s%0d, expected E+1 to E+3", name,
                        irq_cycle < end_cycle ? "" : "+", irq_cycle - end_cycle));
    end
    wait_abort_done(job.tag, 0);
    finish_job(job);
    if (!job.aborted) begin
      int unsigned marked = tme_model_marked_count();
      int unsigned budget_stops = tme_model_budget_count();
      if (done_info != {16'(marked), 16'(job.tag)}) begin
        tb_fail($sformatf("%s: DONE_INFO 0x%08h, the model gives %0d marked CTUs", name,
                          done_info, marked));
      end
      if (budget_info != budget_stops) begin
        tb_fail($sformatf("%s: BUDGET_INFO 0x%08h, the model gives %0d", name, budget_info,
                          budget_stops));
      end
      if (end_status[IntMarked] != (marked != 0) ||
          end_status[IntBudgetStop] != (budget_stops != 0)) begin
        tb_fail($sformatf({"%s: INT_STATUS 0x%08h, the model gives %0d marked and %0d ",
                           "budget-stopped CTUs"}, name, end_status, marked, budget_stops));
      end
    end
  end

  // The block goes on
  if (next != null) check_next_job(next);
  else apb_read_check(RegStatus, 0);
  apb_read(RegIntStatus, status);
  if (status[IntAbortDone]) tb_fail($sformatf("%s: abort-done raised again", name));
  dram.error_ranges.delete();
  tme_model_error_clear();
  $display("%s: %s, irq_o %s", name, stops ? "job stopped" : "job completed",
           irq_cycle < 0 ? "low up to E+8" :
           $sformatf("seen high on E+%0d", irq_cycle - end_cycle));
endtask

// Gaps of 1 to 4 edges each way, and of 16 with long_gap. +ends=b_first or +ends=beat_first
// keeps one order.
function void end_gaps(ref int gaps[$], input bit long_gap = 0);
  string order = "both";
  void'($value$plusargs("ends=%s", order));
  for (int k = 1; k <= (long_gap ? 5 : 4); k++) begin
    int apart = k == 5 ? 16 : k;
    if (order != "beat_first") gaps.push_back(apart);
    if (order != "b_first") gaps.push_back(-apart);
  end
endfunction

// One-CTU jobs, the ABORT swept from three edges before the earlier end to three after the
// later, every other one with a job queued
task test_abort_ends_apart();
  int gaps[$];
  int unsigned count = 0;
  tme_job job;
  longint idle_cycle;
  longint busy_cycle;
  setup_tables();
  end_gaps(gaps);
  foreach (gaps[g]) begin
    int apart = gaps[g] < 0 ? -gaps[g] : gaps[g];
    for (int offset = -apart - 3; offset <= 3; offset++) begin
      tme_job next = null;
      job = end_job(64, 64);
      if (count++ % 2 == 1) begin
        next = new_job(64, 64);
        fill_moving(next);
      end
      abort_ends_apart(job, gaps[g], offset, next);
    end
  end

  // A last job after them all
  job = new_job(128, 64);
  fill_moving(job);
  push_job(job);
  wait_busy(job, idle_cycle, busy_cycle);
  finish_job(job);
  apb_read_check(RegStatus, 0);
endtask

// Jobs of two and three CTU columns under a random TREADY and random memory timing, so that
// only the last record and the last B are placed. The ABORT comes on the edge before the
// earlier end, on it, just before and on the later one, and on one edge drawn from the whole
// sweep. Two gaps of 16 edges come after those of 1 to 4.
task test_abort_ends_apart_ctus();
  int gaps[$];
  int unsigned count = 0;
  bit timing = 1;
  setup_tables();
  end_gaps(gaps, 1);
  fork
    while (timing) begin
      dram.b_latency = rng.chance(20) ? rng.range(40, 150) : rng.range(1, 12);
      @(bench.tick);
    end
  join_none
  foreach (gaps[g]) begin
    int apart = gaps[g] < 0 ? -gaps[g] : gaps[g];
    int offsets[5] = '{-apart - 1, -apart, -1, 0, rng.range(-apart - 3, 3)};
    foreach (offsets[o]) begin
      tme_job job;
      tme_job next = null;
      if (apart == 1 && o == 1) continue;
      job = end_job(count % 3 == 2 ? 192 : 128, 64);
      if (count++ % 2 == 0) begin
        next = new_job(64, 64);
        fill_moving(next);
      end
      dram_busy();
      sink.ready_pct = rng.range(40, 90);
      sink.stall_max = 30;
      sink.stall_pct = 5;
      abort_ends_apart(job, gaps[g], offsets[o], next);
      sink.ready_pct = 100;
      sink.stall_max = 0;
      dram_plain();
    end
  end
  timing = 0;
  dram.b_latency = 4;
endtask
