// Stimulus for cover points that no other test reaches

localparam int unsigned RegJobFme = 'h084;

task wait_running();
  logic [31:0] status;
  do apb_read(RegStatus, status); while (!status[0]);
endtask

// Cycle of the last read beat of the running job, once no read has been outstanding for a while
task wait_reads_quiet(output longint last_read);
  int unsigned quiet = 0;
  last_read = bench.cycle;
  while (quiet < 100) begin
    @(bench.tick);
    if (dram.outstanding > 0) begin
      last_read = bench.cycle;
      quiet = 0;
    end else begin
      quiet++;
    end
  end
endtask

task abort_running(tme_job job);
  abort_write(job.tag);
  job.aborted = 1;
  wait_abort_done(job.tag, 1);
  finish_job(job);
  $display("job %0d aborted after %0d of %0d records", job.tag, job.records.size(), job.ctus());
endtask

// Aborts aimed at each stage of the CTU pipeline and at an idle block
task test_abort_stages();
  tme_program slow;
  tme_job job;
  longint last_read;
  longint gap;
  int unsigned margin = 512;
  write_lambda_table();
  slow.push_back(step(SrcZero, 1, 24, 24, 0, 0, 0, 1));
  write_program(0, slow);
  write_program(1, program_small());

  // Idle
  abort_write(900);
  wait_abort_done(900, 0);

  // Fetch: the first reads are still outstanding
  dram_plain(300);
  job = new_job(320, 128);
  fill_moving(job);
  push_job(job);
  wait_running();
  abort_running(job);

  // Search: one CTU with every read done and a long search ahead
  dram_plain(16);
  job = new_job(64, 64);
  fill_moving(job);
  push_job(job);
  wait_running();
  wait_reads_quiet(last_read);
  if (job.records.size() != 0) tb_fail("the record came before the search abort");
  abort_running(job);

  // Refinement: a short search, timed from a first whole run of the same job
  job = new_job(64, 64);
  job.refine = 1;
  job.budget = 20;
  job.program_index = 1;
  fill_moving(job);
  push_job(job);
  wait_running();
  wait_reads_quiet(last_read);
  finish_job(job);
  gap = job.records.size() > 0 ? job.records[0].first_cycle - last_read : 0;
  $display("refinement: first record beat %0d cycles after the last read", gap);
  if (gap <= job.budget + margin) begin
    tb_fail($sformatf("the record leaves %0d cycles after the reads, no later than the search",
                      gap));
  end
  job = new_job(64, 64);
  job.refine = 1;
  job.budget = 20;
  job.program_index = 1;
  fill_moving(job);
  push_job(job);
  wait_running();
  wait_reads_quiet(last_read);
  while (bench.cycle < last_read + (job.budget + margin + gap) / 2) @(bench.tick);
  abort_running(job);

  // Output: in the middle of a record to a slow sink
  sink.ready_pct = 10;
  job = new_job(320, 128);
  fill_moving(job);
  push_job(job);
  while (sink.beats_received % TbCfg.RecordBeats < 8) @(bench.tick);
  abort_running(job);
  sink.ready_pct = 100;

  // The next job runs whole
  job = new_job(128, 64);
  job.program_index = 1;
  fill_moving(job);
  run_job(job);
endtask

// Read errors on the QP map, the motion field and the L1 strips
task test_read_error_streams();
  tme_job job;
  int unsigned lo;
  setup_tables();

  // QP map, second CTU row
  job = new_job(256, 192);
  fill_moving(job);
  lo = job.qp_base + job.qp_stride;
  add_read_error(lo, lo + 1);
  run_job(job);
  check_marked_count(job);
  dram.error_ranges.delete();
  tme_model_error_clear();

  // Motion field in, one block row
  job = new_job(256, 192);
  fill_moving(job);
  job.temporal = 1;
  job.fin_stride = job.fout_stride;
  job.fin_base = layout.alloc($sformatf("field in %0d", job.tag), job.block_rows() * job.fin_stride);
  for (int unsigned by = 0; by < job.block_rows(); by++) begin
    for (int unsigned bx = 0; bx < job.block_cols(); bx++) begin
      int unsigned addr = job.fin_base + by * job.fin_stride + 16 * bx;
      tb_mem_write64(addr, {16'h0, 16'h0, 16'(-4 * int'(bx % 3)), 16'(8 * int'(by % 2))});
      tb_mem_write64(addr + 8, 64'h3);
    end
  end
  lo = job.fin_base + 5 * job.fin_stride + 16 * 4;
  add_read_error(lo, lo + 16, AxiRespDecerr);
  run_job(job);
  check_marked_count(job);
  dram.error_ranges.delete();
  tme_model_error_clear();

  // One bad row of L1 strip 3
  if (TbCfg.Lanes == 2) begin
    job = new_job(640, 128);
    fill_moving(job);
    add_second_reference(job);
    lo = job.ref_base[1] + 90 * job.ref_stride[1] + 64 * 3;
    add_read_error(lo, lo + 64);
    run_job(job);
    check_marked_count(job);
    dram.error_ranges.delete();
    tme_model_error_clear();
  end
endtask

// Refinement deciding by SAD, then by the default SATD
task test_metric_sad();
  setup_tables();
  for (int n = 0; n < 2; n++) begin
    tme_job job = new_job(192, 128);
    job.refine = 1;
    fill_moving(job, 12, 4);
    apb_write(RegJobFme, n == 0 ? 32'h1 : 32'h0);
    run_job(job);
  end
endtask
