// Rules seen at the ports: an abort against a job's end, record events and reserved bits

// Hold the last record beat and the last B of a job until both wait at the ports. The sink
// holds that beat in every record, so for a job of several CTUs the test arms it only once the
// record before the last is in (arm_last_beat).
task hold_job_end(tme_job job);
  sink.hold_beat = job.ctus() == 1 ? TbCfg.RecordBeats - 1 : -1;
  sink.release_cycle = 0;
  sink.held_cycle = 0;
  dram.b_hold_index = dram.b_cycles.size() + job.tile_count() * job.block_rows() - 1;
  dram.b_release_cycle = 0;
  dram.b_held_cycle = 0;
endtask

function void arm_last_beat(tme_job job, int unsigned received);
  if (sink.hold_beat < 0 && sink.records_received == received + job.ctus() - 1) begin
    sink.hold_beat = TbCfg.RecordBeats - 1;
  end
endfunction

task release_job_end();
  sink.hold_beat = -1;
  dram.b_hold_index = -1;
endtask

// Poll STATUS after a push until the job runs. The job started on an edge from idle_cycle - 1
// to busy_cycle - 2, given the access edges of the last read that saw the block idle and the
// first that saw it busy, since a read returns a register as it was in its setup phase.
task wait_busy(tme_job job, output longint idle_cycle, output longint busy_cycle);
  logic [31:0] status;
  idle_cycle = access_cycle;
  for (int n = 0; n < 1000; n++) begin
    apb_read(RegStatus, status);
    if (status[0]) begin
      busy_cycle = access_cycle;
      if (status[31:16] != job.tag) begin
        tb_fail($sformatf("STATUS 0x%08h names another job than %0d", status, job.tag));
      end
      return;
    end
    idle_cycle = access_cycle;
  end
  busy_cycle = access_cycle;
  tb_fail($sformatf("STATUS.busy never rose for job %0d", job.tag));
endtask

// The queued job once it runs: STATUS and SHADOW name it, and it runs whole
task check_next_job(tme_job next);
  logic [31:0] status;
  for (int n = 0; n < 1000; n++) begin
    apb_read(RegStatus, status);
    if (status[0]) break;
  end
  if (!status[0] || status[31:16] != next.tag || status[4:2] != 0) begin
    tb_fail($sformatf("STATUS 0x%08h, expected job %0d running and the queue empty", status,
                      next.tag));
  end
  apb_read_check(RegShadow + 'h00, next.size_word());
  apb_read_check(RegShadow + 'h04, next.ctrl_word());
  finish_job(next);
  if (next.records.size() != next.ctus()) begin
    tb_fail($sformatf("queued job %0d sent %0d of %0d records", next.tag, next.records.size(),
                      next.ctus()));
  end
  apb_read_check(RegDoneInfo, {16'(tme_model_marked_count()), 16'(next.tag)});
endtask

// An ABORT write whose access phase completes offset edges after the edge E that takes both the
// last record beat and the last B of a one-CTU job. From E on the job has ended and the abort
// stops nothing. With queued set a second job waits behind it.
task abort_at_end(int offset, bit queued);
  tme_job job;
  tme_job next;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] done_before;
  logic [31:0] cycles_before;
  logic [31:0] budget_info;
  longint idle_cycle;
  longint busy_cycle;
  longint end_cycle;
  longint abort_cycle;
  int unsigned last_b;
  bit stops = offset < 0;
  string name = $sformatf("abort at E%s%0d%s", offset < 0 ? "" : "+", offset,
                          queued ? ", job queued" : "");

  apb_write(RegIntStatus, 32'h7F);
  apb_write(RegIntEnable, (1 << IntDone) | (1 << IntAbortDone));
  apb_read(RegDoneInfo, done_before);
  apb_read(RegCycles, cycles_before);
  job = new_job(64, 64);
  fill_moving(job);
  hold_job_end(job);
  last_b = dram.b_hold_index;
  push_job(job);
  wait_busy(job, idle_cycle, busy_cycle);
  if (queued) begin
    next = new_job(128, 64);
    fill_moving(next);
    push_job(next);
  end

  // Both ends wait, then E is set a few edges ahead
  for (int n = 0; sink.held_cycle == 0 || dram.b_held_cycle == 0; n++) begin
    if (n == 200_000) begin
      tb_fail($sformatf("%s: the last beat (edge %0d) and the last B (edge %0d) never both waited",
                        name, sink.held_cycle, dram.b_held_cycle));
      release_job_end();
      job.aborted = 1;
      finish_job(queued ? next : job);
      return;
    end
    @(bench.tick);
  end
  if (!sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));
  end_cycle = bench.cycle + 6 + (stops ? -offset : 0);
  sink.release_cycle = end_cycle;
  dram.b_release_cycle = end_cycle;

  // The requester starts the setup phase on the next edge and completes the access two later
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
    // A read can return a register as it was when its access phase began, so this one completes
    // four edges after the write, which leaves room for the two edges an event may take
    @(bench.tick);
    apb_read(RegIntStatus, status);
    if (status[6:0] != ((1 << IntDone) | (1 << IntAbortDone))) begin
      tb_fail($sformatf("%s: INT_STATUS 0x%08h read at E+%0d, expected done and abort-done",
                        name, status, access_cycle - end_cycle));
    end
    apb_read_check(RegAbortInfo, {16'h0, 16'(job.tag)});
    if (!bench.irq) tb_fail($sformatf("%s: irq_o low with done and abort-done enabled", name));
  end

  // The edges at the ports
  while (job.records.size() == 0 || dram.b_cycles.size() <= last_b) @(bench.tick);
  release_job_end();
  if (job.records[0].last_cycle != end_cycle || dram.b_cycles[last_b] != end_cycle ||
      abort_cycle != end_cycle + offset) begin
    tb_fail($sformatf("%s: last beat on edge %0d, last B on %0d and ABORT on %0d, meant %0d and %0d",
                      name, job.records[0].last_cycle, dram.b_cycles[last_b], abort_cycle,
                      end_cycle, end_cycle + offset));
  end

  if (stops) begin
    // The abort drains and the job never completes
    job.aborted = 1;
    wait_abort_done(job.tag, 1);
    apb_read(RegIntStatus, status);
    if (status[IntDone]) tb_fail($sformatf("%s: done raised for an aborted job", name));
    apb_read_check(RegDoneInfo, done_before);
    apb_read_check(RegCycles, cycles_before);
    finish_job(job);
  end else begin
    // Completed as any job: its DONE_INFO, CYCLES and BUDGET_INFO
    apb_read(RegDoneInfo, data);
    if (data[15:0] != job.tag) begin
      tb_fail($sformatf("%s: DONE_INFO 0x%08h does not name job %0d", name, data, job.tag));
      job.aborted = 1;
    end
    apb_read(RegCycles, data);
    if (data < end_cycle - busy_cycle + 1 || data > end_cycle + 3 - idle_cycle) begin
      tb_fail($sformatf("%s: CYCLES %0d, the ports give %0d to %0d", name, data,
                        end_cycle - busy_cycle + 1, end_cycle + 3 - idle_cycle));
    end
    apb_read(RegBudgetInfo, budget_info);
    wait_abort_done(job.tag, 0);
    finish_job(job);
    if (!job.aborted) begin
      apb_read(RegDoneInfo, data);
      if (!queued && data != {16'(tme_model_marked_count()), 16'(job.tag)}) begin
        tb_fail($sformatf("%s: DONE_INFO 0x%08h, the model gives %0d marked CTUs", name, data,
                          tme_model_marked_count()));
      end
      if (budget_info != tme_model_budget_count()) begin
        tb_fail($sformatf("%s: BUDGET_INFO 0x%08h, the model gives %0d", name, budget_info,
                          tme_model_budget_count()));
      end
    end
  end

  // The block goes on
  if (queued) check_next_job(next);
  else apb_read_check(RegStatus, 0);
  apb_read(RegIntStatus, status);
  if (status[IntAbortDone]) tb_fail($sformatf("%s: abort-done raised again", name));
  $display("%s: %s", name, stops ? "job stopped" : "job completed");
endtask

task test_abort_job_end();
  int offsets[8] = '{-20, -3, -2, -1, 0, 1, 2, 3};
  tme_job job;
  longint idle_cycle;
  longint busy_cycle;
  setup_tables();
  foreach (offsets[i]) abort_at_end(offsets[i], 0);
  foreach (offsets[i]) abort_at_end(offsets[i], 1);

  // A last job after them all
  job = new_job(128, 64);
  fill_moving(job);
  push_job(job);
  wait_busy(job, idle_cycle, busy_cycle);
  finish_job(job);
  apb_read_check(RegStatus, 0);
endtask

// Record events: a flag sets its bit only once the sink has taken the record's last beat. The
// sink holds that beat for 200 cycles while INT_STATUS is polled and irq_o watched.
task record_event_held(tme_job job, int unsigned event_bit);
  logic [31:0] status;
  longint release_at;
  longint irq_first = -1;
  bit watching = 1;
  int unsigned reads = 0;
  int unsigned early = 0;
  string name = event_bit == IntMarked ? "marked" : "budget stop";

  apb_write(RegIntStatus, 32'h7F);
  apb_write(RegIntEnable, 32'h7F);
  sink.hold_beat = TbCfg.RecordBeats - 1;
  sink.release_cycle = 0;
  sink.held_cycle = 0;
  push_job(job);
  fork
    while (watching) begin
      @(bench.tick);
      if (bench.irq && irq_first < 0) irq_first = bench.cycle;
    end
  join_none

  while (sink.held_cycle == 0) @(bench.tick);
  if (!sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));
  release_at = sink.held_cycle + 200;
  sink.release_cycle = release_at;

  // Nothing is set while the last beat waits
  do begin
    apb_read(RegIntStatus, status);
    if (access_cycle <= release_at) begin
      reads++;
      if (status != 0 && early++ == 0) begin
        tb_fail($sformatf("%s: INT_STATUS 0x%08h %0d edges before the last beat was taken", name,
                          status, release_at - access_cycle));
      end
    end
  end while (access_cycle < release_at + 4);
  if (early > 1) tb_fail($sformatf("%s: %0d more reads like it", name, early - 1));
  if ((status & 32'h44) != (1 << event_bit)) begin
    tb_fail($sformatf("%s: INT_STATUS 0x%08h %0d edges after the last beat was taken", name,
                      status, access_cycle - release_at));
  end
  while (bench.cycle < release_at + 4) @(bench.tick);
  watching = 0;
  if (irq_first < 0 || irq_first <= release_at || irq_first > release_at + 4) begin
    tb_fail($sformatf("%s: irq_o first seen high on edge %0d, the last beat was taken on %0d", name,
                      irq_first, release_at));
  end
  sink.hold_beat = -1;
  $display("%s: INT_STATUS read %0d times while the last beat waited, irq_o rose %0d edges after",
           name, reads, irq_first - release_at);

  finish_job(job);
  if (job.records.size() != 1 || job.records[0].last_cycle != release_at) begin
    tb_fail($sformatf("%s: the last beat was not taken on edge %0d", name, release_at));
  end
  if (event_bit == IntMarked ? tme_model_marked_count() != 1 : tme_model_budget_count() != 1) begin
    tb_fail($sformatf("%s: the model gives no such record", name));
  end
  apb_write(RegIntStatus, 32'h7F);
  apb_write(RegIntEnable, 0);
endtask

// With a random TREADY, every rise of irq_o (marked and budget stop enabled) must follow a
// flagged record's last beat by one to four edges, and every flagged record must raise it. An
// event sets its bit at most two edges after the handshake and irq_o follows the bit through a
// register, and the testbench sees irq_o as it was just before an edge.
task record_events_random();
  tme_job jobs_run[2];
  longint rises[$];
  logic [31:0] seen[$];
  int unsigned handled = 0;
  int unsigned flagged = 0;
  bit watching = 1;
  tme_record records[$];

  apb_write(RegIntStatus, 32'h7F);
  apb_write(RegIntEnable, (1 << IntMarked) | (1 << IntBudgetStop));
  sink.ready_pct = 35;
  dram_busy();
  jobs_run[0] = new_job(256, 128);
  jobs_run[0].budget = 50;
  jobs_run[1] = new_job(192, 128);
  foreach (jobs_run[j]) begin
    tme_job job = jobs_run[j];
    fill_moving(job);
    add_read_error(job.src_base + 10 * job.src_stride + 64 * (j + 1),
                   job.src_base + 10 * job.src_stride + 64 * (j + 1) + 1);
    add_read_error(job.src_base + 70 * job.src_stride, job.src_base + 70 * job.src_stride + 1);
    push_job(job);
  end
  fork
    begin
      bit last = 0;
      while (watching) begin
        @(bench.tick);
        if (bench.irq && !last) rises.push_back(bench.cycle);
        last = bench.irq;
      end
    end
  join_none

  // Each rise: read the bits and clear them
  while (jobs_run[1].records.size() < jobs_run[1].ctus() || handled < rises.size()) begin
    if (handled < rises.size()) begin
      logic [31:0] status;
      apb_read(RegIntStatus, status);
      seen.push_back(status & 32'h44);
      apb_write(RegIntStatus, status & 32'h44);
      handled++;
    end else begin
      @(bench.tick);
    end
  end
  repeat (20) @(bench.tick);
  watching = 0;
  if (rises.size() > handled) tb_fail("irq_o rose after the last record");
  finish_job(jobs_run[1]);
  sink.ready_pct = 100;
  dram_plain();
  dram.error_ranges.delete();
  tme_model_error_clear();
  apb_write(RegIntEnable, 0);

  // Rises against records
  foreach (jobs_run[j]) foreach (jobs_run[j].records[r]) records.push_back(jobs_run[j].records[r]);
  foreach (records[r]) begin
    logic [31:0] expected = {records[r].header.budget_stop != 0, 3'b000, records[r].header.marked,
                             2'b00};
    int match = -1;
    foreach (rises[i]) begin
      if (rises[i] > records[r].last_cycle && rises[i] <= records[r].last_cycle + 4) match = i;
    end
    if (expected == 0) begin
      if (match >= 0) begin
        tb_fail($sformatf("irq_o rose on edge %0d after record (%0d,%0d) without a flag",
                          rises[match], records[r].header.cx, records[r].header.cy));
      end
      continue;
    end
    flagged++;
    if (match < 0) begin
      tb_fail($sformatf("record (%0d,%0d) of job %0d taken on edge %0d with flags 0x%02h raised no interrupt",
                        records[r].header.cx, records[r].header.cy, records[r].header.tag,
                        records[r].last_cycle, expected));
    end else begin
      if (seen[match] != expected) begin
        tb_fail($sformatf("record (%0d,%0d) of job %0d: INT_STATUS 0x%02h, its flags give 0x%02h",
                          records[r].header.cx, records[r].header.cy, records[r].header.tag,
                          seen[match], expected));
      end
      rises[match] = -100;
    end
  end
  foreach (rises[i]) begin
    if (rises[i] >= 0) tb_fail($sformatf("irq_o rose on edge %0d, not 1 to 4 edges after a flagged record's last beat",
                                         rises[i]));
  end
  $display("%0d records, %0d flagged, %0d rises of irq_o", records.size(), flagged, handled);
  if (flagged < 4) tb_fail("too few flagged records to judge");
endtask

task test_record_irq();
  tme_job job;
  setup_tables();

  // Budget stop
  job = new_job(64, 64);
  job.budget = 50;
  fill_moving(job);
  record_event_held(job, IntBudgetStop);

  // Marked by a source error
  job = new_job(64, 64);
  fill_moving(job);
  add_read_error(job.src_base + 20 * job.src_stride, job.src_base + 20 * job.src_stride + 1);
  record_event_held(job, IntMarked);
  dram.error_ranges.delete();
  tme_model_error_clear();

  record_events_random();
endtask

// Reserved bits read as zero: every register written with all ones where it may be, and read
// back against the fields of the register map
task test_reserved_bits();
  logic [31:0] data;
  int unsigned wrong_steps = 0;
  tme_job job;
  tme_job rejected;
  int unsigned staging[19] = '{
      RegJobSize,
      RegJobCtrl,
      RegJobRange,
      RegJobBudget,
      RegSrcBase,
      RegSrcStride,
      RegRef0Base,
      RegRef0Stride,
      RegRef1Base,
      RegRef1Stride,
      RegQpBase,
      RegQpStride,
      RegFinBase,
      RegFinStride,
      RegFoutBase,
      RegFoutStride,
      RegTscale,
      RegFme,
      RegJobTile
  };
  logic [31:0] build = {
    8'(TbCfg.SadDim),
    8'(TbCfg.RangeY),
    8'(TbCfg.RangeX),
    3'b000,
    TbCfg.SampleBits == 10,
    TbCfg.Bi,
    TbCfg.Amp,
    2'(TbCfg.Lanes)
  };

  // Addresses outside the map, and nothing of the map changed by them
  for (int unsigned a = 0; a < 'h1000; a += 4) begin
    bit mapped = a <= RegErrInfo || (a >= RegJobSize && a <= RegJobTile) ||
        (a >= RegShadow && a <= RegShadow + 'h48) || (a >= RegLambda && a < RegLambda + 4 * NumQp) ||
        (a >= RegStep && a < RegStep + 64 * NumPrograms);
    if (mapped) continue;
    apb_write(a, '1, 1);
    apb_read(a, data, 1);
    if (data != 0) tb_fail($sformatf("unmapped 0x%03h read 0x%08h", a, data));
  end
  for (int unsigned a = RegStep; a < RegStep + 64 * NumPrograms; a += 4) apb_read_check(a, 0);
  for (int unsigned q = 0; q < NumQp; q++) apb_read_check(RegLambda + 4 * q, 0);
  foreach (staging[i]) apb_read_check(staging[i], 0);
  apb_read_check(RegIntEnable, 0);
  apb_read_check(RegIntStatus, 0);

  // Microcode and lambda tables
  for (int unsigned a = RegStep; a < RegStep + 64 * NumPrograms; a += 4) apb_write(a, '1);
  for (int unsigned a = RegStep; a < RegStep + 64 * NumPrograms; a += 4) begin
    logic [31:0] expected = a % 8 == 0 ? 32'h00FF_FF3F : 32'h00FF_FFFF;
    apb_read(a, data);
    if (data != expected && wrong_steps++ < 4) begin
      tb_fail($sformatf("STEP word 0x%03h reads 0x%08h after all ones, expected 0x%08h", a, data,
                        expected));
    end
  end
  if (wrong_steps > 4) tb_fail($sformatf("%0d STEP words in all read back wrong", wrong_steps));
  for (int unsigned q = 0; q < NumQp; q++) apb_write(RegLambda + 4 * q, '1);
  for (int unsigned q = 0; q < NumQp; q++) apb_read_check(RegLambda + 4 * q, 32'h0000_FFFF);

  // Staging registers and INT_ENABLE
  foreach (staging[i]) apb_write(staging[i], '1);
  foreach (staging[i]) apb_read_check(staging[i], ~undefined_bits(staging[i]));
  apb_write(RegIntEnable, '1);
  apb_read_check(RegIntEnable, 32'h0000_007F);
  apb_write(RegIntEnable, 0);

  // ABORT with nothing running, and a PUSH of the all-ones staging, which fails on its size
  apb_write(RegAbort, '1);
  apb_read_check(RegAbort, 0);
  rejected = new();
  rejected.tag = 16'hFFFF;
  rejected.expect_reject = 1;
  rejected.expect_reason = RejSize;
  rejected.index = jobs.size();
  jobs.push_back(rejected);
  apb_write(RegPush, '1);
  apb_read_check(RegPush, 0);
  finish_job(rejected);
  apb_read_check(RegAbortInfo, 32'h0000_FFFF);
  apb_read_check(RegRejectInfo, {12'h0, 4'(RejSize), 16'hFFFF});
  apb_read_check(RegIntStatus, (1 << IntRejected) | (1 << IntAbortDone));
  apb_write(RegIntStatus, '1);
  apb_read_check(RegIntStatus, 0);

  // Read-only registers refuse the write and keep their values
  apb_write(RegId, '1, 1);
  apb_read_check(RegId, IdValue);
  apb_write(RegBuild, '1, 1);
  apb_read_check(RegBuild, build);
  apb_write(RegStatus, '1, 1);
  apb_read_check(RegStatus, 0);
  apb_write(RegDoneInfo, '1, 1);
  apb_read_check(RegDoneInfo, 0);
  apb_write(RegRejectInfo, '1, 1);
  apb_read_check(RegRejectInfo, {12'h0, 4'(RejSize), 16'hFFFF});
  apb_write(RegAbortInfo, '1, 1);
  apb_read_check(RegAbortInfo, 32'h0000_FFFF);
  apb_write(RegCycles, '1, 1);
  apb_read_check(RegCycles, 0);
  apb_write(RegBudgetInfo, '1, 1);
  apb_read_check(RegBudgetInfo, 0);
  apb_write(RegErrAddr, '1, 1);
  apb_read_check(RegErrAddr, 0);
  apb_write(RegErrInfo, '1, 1);
  apb_read_check(RegErrInfo, 0);
  for (int unsigned a = RegShadow; a <= RegShadow + 'h48; a += 4) begin
    apb_write(a, '1, 1);
    apb_read_check(a, 0);
  end


  // A job staged with every undefined bit set runs as without them, and its shadow, status and
  // statistics show none of them. A write error fills ERR_INFO.
  write_lambda_table();
  write_program(0, program_small());
  job = new_job(128, 64);
  job.metric = 0;
  job.clip = 0;
  fill_moving(job);
  dram.write_error_ranges.push_back('{job.fout_base + job.fout_stride,
                                    job.fout_base + job.fout_stride + 1, AxiRespSlverr});
  dram.error_log.delete();
  push_job(job, 0, 1);
  apb_read_check(RegJobSize, job.size_word());
  apb_read_check(RegJobCtrl, job.ctrl_word());
  apb_read_check(RegJobRange, job.range_word());
  apb_read_check(RegJobBudget, job.budget);
  apb_read_check(RegFme, job.fme_word());
  apb_read_check(RegJobTile, job.tile_word());
  wait_running();
  apb_read_check(RegStatus, {16'(job.tag), 16'h0001});
  apb_read_check(RegShadow + 'h00, job.size_word());
  apb_read_check(RegShadow + 'h04, job.ctrl_word());
  apb_read_check(RegShadow + 'h08, job.range_word());
  apb_read_check(RegShadow + 'h0C, job.budget);
  apb_read_check(RegShadow + 'h44, job.fme_word());
  apb_read_check(RegShadow + 'h48, job.tile_word());
  finish_job(job);
  apb_read_check(RegDoneInfo, {16'(tme_model_marked_count()), 16'(job.tag)});
  apb_read_check(RegBudgetInfo, tme_model_budget_count());
  check_error_capture(job, "after a write error");
  apb_read_check(RegIntStatus, (1 << IntDone) | (1 << IntWriteError));
  apb_read_check(RegStatus, 0);
  dram.write_error_ranges.delete();
endtask
