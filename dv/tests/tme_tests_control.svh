// Registers, queue, tables, reset, abort and programs

// Rows placed just below 4 KB boundaries with odd strides; the memory model flags any
// burst that crosses one
task test_axi_4k_rows();
  tme_job job = new();
  setup_tables();
  job.width = 320;
  job.height = 128;
  job.bit10 = TbCfg.SampleBits == 10;
  job.num_refs = 1;
  job.range_x = TbCfg.RangeX;
  job.range_y = TbCfg.RangeY;
  job.budget = 100_000;
  job.tag = next_tag++;
  job.src_stride = 64 * 13;
  job.ref_stride[0] = 64 * 11;
  job.qp_stride = 64;
  job.fout_stride = 64 * 7;
  job.tscale = '{256, 256};
  job.src_base = layout.alloc("source", job.height * job.src_stride, 0, 4096, 4096 - 64);
  job.ref_base[0] = layout.alloc("reference", job.height * job.ref_stride[0], 0, 4096, 4096 - 64);
  job.qp_base = layout.alloc("QP map", job.ctu_rows() * job.qp_stride, 0, 4096, 4096 - 64);
  job.fout_base = layout.alloc("field out", job.block_rows() * job.fout_stride, 1, 4096, 4096 - 64);
  fill_moving(job);
  dram_busy();
  run_job(job);
  if (dram.protocol_errors == 0) begin
    $display("no burst crossed a 4 KB boundary (%0d source and %0d strip bursts)",
             dram.read_bursts[IdSource], dram.read_bursts[IdStripL0]);
  end
endtask

// Predictors far beyond each edge of a reduced range, with the four-offset program on the
// temporal and the MVP start
task test_range_edge_predictors();
  tme_program four;
  int far_x[8];
  int far_y[8];
  int scales[3] = '{256, -256, 384};
  write_lambda_table();
  for (int s = 0; s < 4; s++) four.push_back(step(SrcTemporal, 2, 2, 2, 0, s / 2, s % 2));
  for (int s = 0; s < 4; s++) four.push_back(step(SrcMvp, 2, 2, 2, 0, s % 2, s / 2, s == 3));
  write_program(0, four);
  foreach (scales[n]) begin
    tme_job job = new_job(256, 192);
    int unsigned rx = 20 + 3 * n;
    int unsigned ry = 12 + n;
    int dx[];
    int dy[];
    job.range_x = rx;
    job.range_y = ry;
    job.temporal = 1;
    job.tscale[0] = scales[n];
    job.fin_stride = job.fout_stride;
    job.fin_base =
        layout.alloc($sformatf("field in %0d", job.tag), job.block_rows() * job.fin_stride);

    // Temporal entries beyond each edge, both parities
    far_x = '{
        4 * (rx + 30),
        -4 * (rx + 30) - 3,
        0,
        1,
        4 * (rx + 7) + 2,
        -4 * (rx + 5),
        4 * rx,
        -4 * rx - 4
    };
    far_y = '{
        0,
        2,
        4 * (ry + 20),
        -4 * (ry + 20) - 1,
        4 * (ry + 9),
        -4 * (ry + 3) + 1,
        4 * ry,
        -4 * ry - 4
    };
    for (int unsigned by = 0; by < job.block_rows(); by++) begin
      for (int unsigned bx = 0; bx < job.block_cols(); bx++) begin
        int unsigned addr = job.fin_base + by * job.fin_stride + 16 * bx;
        int k = (bx + 3 * by) % 8;
        tb_mem_write64(addr, {16'h0, 16'h0, 16'(far_y[k]), 16'(far_x[k])});
        tb_mem_write64(addr + 8, 64'h1);
      end
    end

    // True motion at the range corner, odd in x
    dx = new[job.block_cols() * job.block_rows()];
    dy = new[job.block_cols() * job.block_rows()];
    foreach (dx[i]) begin
      dx[i] = (i % 2) ? int'(rx) - 1 : -int'(rx);
      dy[i] = (i % 3) ? -int'(ry) + 1 : int'(ry) - 2;
    end
    content.fill_texture(job.ref_base[0], job.ref_stride[0], 1, job.width, job.height);
    content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0], 1,
                       job.width, job.height, dx, dy, 1);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 22, 30);
    run_job(job);

    // The first CTU takes its MVPs from the temporal entries, so some lie beyond the range
    if (job.records.size() > 0) begin
      int beyond = 0;
      for (int unsigned u = 0; u < NumUnits; u++) begin
        int mvp_x;
        int mvp_y;
        decode_mvp(job.records[0].beats[1], u, mvp_x, mvp_y);
        if ((mvp_x + 2) >>> 2 < -int'(rx) || (mvp_x + 2) >>> 2 >= int'(rx) ||
            (mvp_y + 2) >>> 2 < -int'(ry) || (mvp_y + 2) >>> 2 >= int'(ry)) begin
          beyond++;
        end
      end
      if (beyond == 0) tb_fail("no MVP of the first CTU lies beyond the range");
    end
  end
endtask

// A first frame without a temporal field, then a second that reads the first one's field
task test_temporal_two_frames();
  tme_program steps;
  tme_job first;
  tme_job second;
  int dx[];
  int dy[];
  write_lambda_table();
  steps.push_back(step(SrcTemporal, 2, 6, 4, 0));
  steps.push_back(step(SrcPrior, 1, 2, 2, 0, 0, 0, 1));
  write_program(0, steps);

  first = new_job(256, 192);
  fill_moving(first, 10, 1);
  first.temporal   = 0;
  first.fin_base   = 0;
  first.fin_stride = 0;
  run_job(first);

  // The second frame moves on by the same per-block motion and uses the first's field
  second = new_job(256, 192);
  second.temporal = 1;
  second.fin_base = first.fout_base;
  second.fin_stride = first.fout_stride;
  second.tscale[0] = 256;
  dx = new[second.block_cols() * second.block_rows()];
  dy = new[second.block_cols() * second.block_rows()];
  foreach (dx[i]) begin
    dx[i] = 5;
    dy[i] = -3;
  end
  content.fill_moved(second.ref_base[0], second.ref_stride[0], first.src_base, first.src_stride, 1,
                     256, 192, dx, dy, 0);
  content.fill_moved(second.src_base, second.src_stride, second.ref_base[0], second.ref_stride[0],
                     1, 256, 192, dx, dy, 1);
  content.fill_qp(second.qp_base, second.qp_stride, second.ctu_cols(), second.ctu_rows(), 25, 35);
  run_job(second);
endtask

// Reset in mid-traffic with the memory model and sink reset alongside, then a full job
task test_reset_mid_traffic();
  tme_job job;
  logic [31:0] data;
  int unsigned received;
  setup_tables();
  dram_busy();
  job = new_job(320, 192);
  fill_moving(job);
  push_job(job);
  while (job.records.size() < 3) @(bench.tick);
  repeat (37) @(bench.tick);
  $display("reset at cycle %0d with %0d reads outstanding", bench.cycle, dram.outstanding);
  if (dram.outstanding == 0) tb_fail("no read was outstanding when reset was applied");

  // The records seen so far must match the model's first ones
  reset_block(5);
  job.aborted = 1;
  finish_job(job);
  tme_model_reset();
  received = sink.records_received;

  // First access right after reset, then the reset values
  apb_read(RegId, data);
  if (data != IdValue) tb_fail($sformatf("ID 0x%08h after reset", data));
  apb_read_check(RegStatus, 0);
  apb_read_check(RegIntStatus, 0);
  apb_read_check(RegJobSize, 0);
  apb_read_check(RegLambda + 4 * 30, 0);
  apb_read_check(RegStep, 0);
  apb_read_check(RegStep + 4, 0);
  repeat (2000) @(bench.tick);
  if (sink.records_received != received) tb_fail("a record arrived after reset");

  // A whole job after reset
  setup_tables();
  dram_plain(20);
  job = new_job(192, 128);
  fill_moving(job);
  run_job(job);
endtask

// Software's reset without the memory side: abort, wait for abort-done with the queue empty,
// then reset the block alone while the memory model and the sink run on
task test_abort_then_reset();
  tme_job job;
  logic [31:0] data;
  setup_tables();
  dram_plain(150);
  job = new_job(320, 128);
  fill_moving(job);
  push_job(job);
  while (job.records.size() < 2) @(bench.tick);
  abort_write(job.tag);
  job.aborted = 1;
  wait_abort_done(job.tag, 1);
  finish_job(job);
  apb_read_check(RegStatus, 0);
  if (dram.outstanding != 0) tb_fail("reads outstanding after abort-done");

  bench.block_rst_n = 1'b0;
  repeat (5) @(bench.tick);
  bench.block_rst_n = 1'b1;
  tme_model_reset();
  apb_read(RegId, data);
  if (data != IdValue) tb_fail($sformatf("ID 0x%08h after reset", data));

  // A whole job after the block's own reset
  setup_tables();
  dram_plain(20);
  job = new_job(192, 128);
  fill_moving(job);
  run_job(job);
endtask

// The first access after reset ends is served with no wait state. Reset is applied at the
// next edge, which is also the one that starts the setup phase of a request made now.
task test_apb_first_cycle();
  logic [31:0] data;
  bit slverr;
  tme_job job;
  for (int n = 0; n < 3; n++) begin
    bench.rst_n = 1'b0;
    tme_model_reset();
    repeat (3) @(bench.tick);
    bench.rst_n = 1'b1;
    if (n == 0) apb_access(0, RegId, '0, data, slverr);
    else apb_access(1, RegIntEnable, 32'h3F, data, slverr);
    if (n == 0 && (data != IdValue || slverr)) begin
      tb_fail($sformatf("first read after reset gave 0x%08h, PSLVERR %0b", data, slverr));
    end
    if (n > 0) begin
      tme_model_apb_write(RegIntEnable, 32'h3F);
      if (slverr) tb_fail("first write after reset answered with PSLVERR");
      apb_read_check(RegIntEnable, 32'h3F);
    end
  end

  // A staging write in the first cycle, then a job
  bench.rst_n = 1'b0;
  tme_model_reset();
  repeat (3) @(bench.tick);
  bench.rst_n = 1'b1;
  apb_write(RegJobBudget, 32'h1234);
  apb_read_check(RegJobBudget, 32'h1234);
  setup_tables();
  job = new_job(128, 64);
  fill_moving(job);
  run_job(job);
endtask

// A sink that is ready one cycle in ten, with long stalls
task test_stream_backpressure();
  tme_job job;
  setup_tables();
  sink.ready_pct = 10;
  sink.stall_max = 3000;
  sink.stall_pct = 1;
  dram_busy();
  job = new_job(256, 128);
  fill_moving(job);
  run_job(job);
  sink.ready_pct = 100;
  sink.stall_max = 0;
  job = new_job(128, 128);
  fill_moving(job);
  run_job(job);
endtask

// Four queued jobs behind a long one, then a push that finds the queue full
task test_queue_full();
  tme_program slow;
  tme_job held[$];
  tme_job extra;
  logic [31:0] status;
  write_lambda_table();
  slow.push_back(step(SrcZero, 1, 24, 24, 0, 0, 0, 1));
  write_program(0, slow);
  write_program(1, program_small());
  for (int i = 0; i < 5; i++) begin
    tme_job job = new_job(128, 64);
    job.program_index = i == 0 ? 0 : 1;
    fill_moving(job);
    push_job(job);
    held.push_back(job);
    if (i == 0) begin
      do apb_read(RegStatus, status); while (!status[0]);
    end
  end
  apb_read(RegStatus, status);
  if (status[4:2] != 4 || !status[5] || status[31:16] != held[0].tag) begin
    tb_fail($sformatf("STATUS 0x%08h with one job running and four queued", status));
  end
  extra = new_job(64, 64);
  fill_moving(extra);
  push_job(extra, 1);
  apb_read(RegIntStatus, status);
  if (!status[IntOverflow]) tb_fail("INT_STATUS.overflow not set by a push to a full queue");
  apb_read(RegStatus, status);
  if (status[4:2] != 4) tb_fail($sformatf("queue count %0d after a refused push", status[4:2]));
  apb_write(RegIntStatus, 1 << IntOverflow);
  apb_read_check(RegIntStatus, 0, 1 << IntOverflow);
  finish_job(held[4]);
  apb_read_check(RegStatus, 0);
endtask

// Table writes are refused while a job runs or waits
task test_table_write_busy();
  tme_program slow;
  tme_job job;
  tme_job next;
  write_lambda_table();
  slow.push_back(step(SrcZero, 1, 16, 16, 0, 0, 0, 1));
  write_program(0, slow);
  job = new_job(192, 64);
  fill_moving(job);
  push_job(job);

  // Right after the push the queue or the engine holds the job
  write_lambda(30, 16'h7777, 1);
  write_program(0, program_small(), 1);
  apb_read_check(RegLambda + 4 * 30, lambda_written[30]);
  apb_read_check(RegStep, slow[0].low_word());
  apb_read_check(RegStep + 4, slow[0].high_word());
  while (job.records.size() < 1) @(bench.tick);
  write_lambda(12, 16'h0001, 1);
  write_program(3, program_small(), 1);
  next = new_job(128, 64);
  fill_moving(next);
  push_job(next);
  write_lambda(31, 16'h0002, 1);
  finish_job(next);

  // Idle again: the writes are taken
  write_lambda(30, 16'h0123);
  apb_read_check(RegLambda + 4 * 30, 16'h0123);
  write_program(0, program_small());
  job = new_job(128, 64);
  fill_moving(job);
  run_job(job);
endtask

// Every reject reason, and a valid job afterwards
task test_reject_reasons();
  tme_program bad[$];
  tme_program steps;
  tme_job job;
  tme_job valid;
  write_lambda_table();
  write_program(0, program_small());

  // Programs 1 to 7 each hold one illegal step; program 8 has garbage after its last step
  steps = program_small();
  steps[0].rate = 3;
  write_program(1, steps);
  steps = program_small();
  steps[1].src = 5;
  write_program(2, steps);
  steps = program_small();
  steps[0].src = SrcPrior;
  write_program(3, steps);
  steps = program_small();
  steps[0].half_w = TbCfg.RangeX + 1;
  write_program(4, steps);
  steps = program_small();
  steps[1].corner = 2;
  write_program(5, steps);
  steps.delete();
  for (int s = 0; s < 8; s++) steps.push_back(step(SrcZero, 1, 1, 1));
  write_program(6, steps);
  steps = program_small();
  steps[1].half_h = TbCfg.RangeY + 1;
  write_program(7, steps);
  steps.delete();
  steps.push_back(step(SrcZero, 1, 2, 2, 0, 0, 0, 1));
  steps.push_back(step(7, 3, 255, 255, 255));
  write_program(8, steps);

  for (int n = 0; n < 28; n++) begin
    job = new_job(128, 64);
    job.expect_reject = 1;
    case (n)
      0: begin
        job.width = 0;
        job.expect_reason = RejSize;
      end
      1: begin
        job.height = 12;
        job.expect_reason = RejSize;
      end
      2: begin
        job.width = 4104;
        job.expect_reason = RejSize;
      end
      3: begin
        job.height = 4360;
        job.budget = 0;
        job.expect_reason = RejSize;
      end
      4: begin
        job.bit10 = 1;
        job.expect_reason = TbCfg.SampleBits == 8 ? RejDepth : RejStride;
      end
      5: begin
        job.src_base += 32;
        job.expect_reason = RejAlign;
      end
      6: begin
        job.ref_stride[0] += 16;
        job.expect_reason = RejAlign;
      end
      7: begin
        job.fout_base += 8;
        job.expect_reason = RejAlign;
      end
      8: begin
        job.temporal = 1;
        job.fin_base = 64 * 1001 + 4;
        job.fin_stride = 64;
        job.expect_reason = RejAlign;
      end
      9: begin
        job.src_stride = 64;
        job.expect_reason = RejStride;
      end
      10: begin
        job.qp_stride = 0;
        job.expect_reason = RejStride;
      end
      11: begin
        job.fout_stride   = 0;
        job.expect_reason = RejStride;
      end
      12: begin
        job.num_refs = 0;
        job.expect_reason = RejRefs;
      end
      13: begin
        job.num_refs = 3;
        job.expect_reason = RejRefs;
      end
      14: begin
        job.range_x = 0;
        job.expect_reason = RejRange;
      end
      15: begin
        job.range_y = TbCfg.RangeY + 1;
        job.expect_reason = RejRange;
      end
      16: begin
        job.budget = 0;
        job.expect_reason = RejBudget;
      end
      17: begin
        job.program_index = 1;
        job.expect_reason = RejProgram;
      end
      18: begin
        job.program_index = 2;
        job.expect_reason = RejProgram;
      end
      19: begin
        job.program_index = 3;
        job.expect_reason = RejProgram;
      end
      20: begin
        job.program_index = 4;
        job.expect_reason = RejProgram;
      end
      21: begin
        job.program_index = 5;
        job.expect_reason = RejProgram;
      end
      22: begin
        job.program_index = 6;
        job.expect_reason = RejProgram;
      end
      23: begin
        job.program_index = 7;
        job.expect_reason = RejProgram;
      end
      24: begin
        job.program_index = 15;
        job.expect_reason = RejProgram;
      end
      25: begin
        job.amp = 1;
        job.expect_reason = TbCfg.Amp ? RejNone : RejFeature;
      end
      26: begin
        job.bi = 1;
        job.expect_reason = RejFeature;
      end
      27: begin
        job.ref_base[1] = 12;
        job.ref_stride[1] = 8;
        job.fin_base = 4;
        job.fin_stride = 4;
        job.expect_reason = RejNone;
      end
      default: ;
    endcase
    if (job.expect_reason == RejNone) begin
      job.expect_reject = 0;
      fill_moving(job);
    end
    push_job(job);
    finish_job(job);
    if (job.expect_reject) begin
      logic [31:0] status;
      apb_read(RegIntStatus, status);
      if (!status[IntRejected])
        tb_fail($sformatf("INT_STATUS.rejected not set for job %0d", job.tag));
      apb_write(RegIntStatus, 1 << IntRejected);
    end
  end

  // Steps after the last flag are not checked
  valid = new_job(128, 64);
  valid.program_index = 8;
  fill_moving(valid);
  run_job(valid);
endtask

// Abort with the tag rule
task abort_write(int unsigned tag, bit expect_err = 0);
  apb_write(RegAbort, tag, expect_err);
endtask

task wait_abort_done(int unsigned tag, bit stopped);
  logic [31:0] status;
  logic [31:0] info;
  do begin
    repeat (10) @(bench.tick);
    apb_read(RegIntStatus, status);
  end while (!status[IntAbortDone]);
  apb_read(RegAbortInfo, info);
  if (info[15:0] != tag || info[16] != stopped) begin
    tb_fail($sformatf("ABORT_INFO 0x%08h, expected tag %0d stopped %0b", info, tag, stopped));
  end
  apb_write(RegIntStatus, 1 << IntAbortDone);
  repeat (50) @(bench.tick);
  apb_read(RegIntStatus, status);
  if (status[IntAbortDone]) tb_fail("abort-done raised twice for one ABORT write");
endtask

task test_abort();
  tme_job first;
  tme_job second;
  logic [31:0] status;
  logic [31:0] info;
  int unsigned bursts;
  setup_tables();

  // Idle: nothing to stop, abort-done at once
  abort_write(77);
  wait_abort_done(77, 0);

  // Abort the running job in mid-picture; the queued one runs whole
  dram_plain(300);
  first = new_job(320, 128);
  fill_moving(first);
  second = new_job(128, 128);
  fill_moving(second);
  push_job(first);
  push_job(second);
  while (first.records.size() < 2) @(bench.tick);
  // Abort just after a read is issued, so the drain outlasts the next APB accesses
  bursts = dram.outstanding;
  while (dram.outstanding <= bursts) begin
    bursts = dram.outstanding;
    @(bench.tick);
  end
  abort_write(first.tag);
  apb_read(RegStatus, status);
  if (!status[1]) tb_fail($sformatf("STATUS 0x%08h: no abort drain after the ABORT write", status));
  abort_write(first.tag, 1);
  first.aborted = 1;
  wait_abort_done(first.tag, 1);
  $display("job %0d aborted after %0d of %0d records", first.tag, first.records.size(),
           first.ctus());
  dram_plain(16);
  finish_job(second);
  if (first.records.size() == first.ctus()) tb_fail("the abort stopped no record");

  // A tag that is not running stops nothing
  first = new_job(192, 128);
  fill_moving(first);
  push_job(first);
  while (first.records.size() < 1) @(bench.tick);
  abort_write(first.tag + 1000);
  wait_abort_done(first.tag + 1000, 0);
  finish_job(first);

  // An abort meant for a job that is just ending must not stop the next one
  for (int n = 0; n < 4; n++) begin
    first = new_job(64, 64);
    fill_moving(first);
    second = new_job(128, 64);
    fill_moving(second);
    push_job(first);
    push_job(second);
    while (first.records.size() < first.ctus()) @(bench.tick);
    repeat (4 * n) @(bench.tick);
    abort_write(first.tag);
    do begin
      apb_read(RegIntStatus, status);
    end while (!status[IntAbortDone]);
    apb_read(RegAbortInfo, info);
    if (info[15:0] != first.tag) tb_fail($sformatf("ABORT_INFO 0x%08h names another job", info));
    first.aborted = info[16];
    apb_write(RegIntStatus, 1 << IntAbortDone);
    finish_job(second);
    if (second.records.size() != second.ctus()) tb_fail("the abort of an ending job hit the next");
  end
endtask

// Programs whose candidates overrun the budget, down to a budget of one cycle
task test_budget_overrun();
  tme_program  wide;
  int unsigned budgets[5] = '{1, 37, 700, 3000, 20000};
  write_lambda_table();
  wide.push_back(step(SrcZero, 1, 32, 32, 0));
  wide.push_back(step(SrcPrior, 2, 8, 8, 4, 0, 0, 1));
  write_program(0, wide);
  foreach (budgets[i]) begin
    tme_job job = new_job(128, 128);
    int unsigned stops = 0;
    job.budget = budgets[i];
    fill_moving(job);
    dram_plain(64);
    run_job(job);
    foreach (job.records[r]) stops += job.records[r].header.budget_stop[0];
    $display("budget %0d: %0d of %0d CTUs stopped at the budget", job.budget, stops, job.ctus());
    if (budgets[i] < 20000 && stops != job.ctus()) tb_fail("a CTU did not reach its budget");
  end
endtask

// Register map: identity, reset values, access rules, interrupts and the shadow copy
task test_registers();
  logic [31:0] data;
  logic [31:0] build;
  tme_job job;
  tme_program slow;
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
  build = {
    8'(TbCfg.SadDim),
    8'(TbCfg.RangeY),
    8'(TbCfg.RangeX),
    3'b000,
    TbCfg.SampleBits == 10,
    TbCfg.Bi,
    TbCfg.Amp,
    2'(TbCfg.Lanes)
  };
  apb_read_check(RegId, IdValue);
  apb_read_check(RegBuild, build);
  foreach (staging[i]) apb_read_check(staging[i], 0);
  for (int unsigned a = RegShadow; a <= RegShadow + 'h48; a += 4) apb_read_check(a, 0);
  apb_read_check(RegDoneInfo, 0);
  apb_read_check(RegRejectInfo, 0);
  apb_read_check(RegAbortInfo, 0);

  // Read-only, write-only and unmapped addresses
  apb_write(RegId, 32'h0, 1);
  apb_write(RegStatus, 32'h0, 1);
  apb_write(RegShadow, 32'h1, 1);
  apb_read_check(RegId, IdValue);
  apb_read_check(RegPush, 0);
  apb_read_check(RegAbort, 0);
  apb_write(12'h038, 32'h1, 1);
  apb_read(12'h038, data, 1);
  if (data != 0) tb_fail($sformatf("unmapped read gave 0x%08h", data));
  apb_read(12'h2D0, data, 1);
  apb_write(12'h104, 32'h1, 1);
  apb_write(12'h108, 32'h1, 1);
  apb_write(12'h10C, 32'h1, 1);
  apb_read(12'h10C, data, 1);

  // Staging registers read back with undefined bits zero
  apb_write(RegJobSize, 32'hFFFF_FFFF);
  apb_read_check(RegJobSize, 32'h1FFF_3FFF);
  apb_write(RegJobTile, 32'hFFFF_FFFF);
  apb_read_check(RegJobTile, 32'h00FF_007F);
  apb_write(RegJobRange, 32'hFFFF_FFFF);
  apb_read_check(RegJobRange, 32'h00FF_00FF);
  apb_write(RegJobBudget, 32'hFFFF_FFFF);
  apb_read_check(RegJobBudget, 32'h000F_FFFF);
  apb_write(RegJobCtrl, 32'hFFFF_FFFF);
  apb_read_check(RegJobCtrl, 32'hFFFF_0F7F);
  apb_write(RegLambda, 32'hFFFF_FFFF);
  apb_read_check(RegLambda, 32'h0000_FFFF);
  reset_block(4);
  tme_model_reset();

  // Interrupt enable, level and clear
  apb_write(RegIntEnable, 1 << IntAbortDone);
  abort_write(5);
  repeat (3) @(bench.tick);
  if (!bench.irq) tb_fail("irq_o low with abort-done set and enabled");
  apb_write(RegIntEnable, 0);
  repeat (2) @(bench.tick);
  if (bench.irq) tb_fail("irq_o high with every interrupt disabled");
  apb_read_check(RegIntStatus, 1 << IntAbortDone);
  apb_write(RegIntStatus, 1 << IntAbortDone);
  apb_read_check(RegIntStatus, 0);

  // Shadow copy of a running job
  write_lambda_table();
  slow.push_back(step(SrcZero, 1, 16, 16, 0, 0, 0, 1));
  write_program(0, slow);
  job = new_job(128, 64);
  fill_moving(job);
  push_job(job);
  do apb_read(RegStatus, data); while (!data[0]);
  apb_read_check(RegShadow + 'h00, job.size_word());
  apb_read_check(RegShadow + 'h04, job.ctrl_word());
  apb_read_check(RegShadow + 'h08, job.range_word());
  apb_read_check(RegShadow + 'h0C, job.budget);
  apb_read_check(RegShadow + 'h10, job.src_base);
  apb_read_check(RegShadow + 'h18, job.ref_base[0]);
  apb_read_check(RegShadow + 'h38, job.fout_base);
  apb_read_check(RegStatus, {16'(job.tag), 16'h0001}, 32'hFFFF_0003);
  finish_job(job);
  apb_read_check(RegShadow, 0);
  apb_read_check(RegIntStatus, 1 << IntDone, 1 << IntDone);
  apb_read_check(RegDoneInfo, {16'h0, 16'(job.tag)});
endtask
