// Read and write errors

// One bad row of L0 strip 3: CTUs whose window holds the strip are marked, later ones recover
task test_read_error_window();
  tme_job job;
  logic [31:0] status;
  int unsigned lo;
  setup_tables();
  job = new_job(640, 128);
  fill_moving(job);
  lo = job.ref_base[0] + 100 * job.ref_stride[0] + 64 * 3;
  add_read_error(lo, lo + 64);
  apb_write(RegIntEnable, 1 << IntMarked);
  run_job(job);
  apb_read(RegIntStatus, status);
  if (!status[IntMarked]) tb_fail("INT_STATUS.marked not set after marked CTUs");
  if (!bench.irq) tb_fail("irq_o low with INT_STATUS.marked set and enabled");
  check_marked_count(job);
  apb_write(RegIntStatus, 1 << IntMarked);
  apb_read_check(RegIntStatus, 0, 1 << IntMarked);
  @(bench.tick);
  if (bench.irq) tb_fail("irq_o high after INT_STATUS was cleared");

  // The same picture again with the error gone
  dram.error_ranges.delete();
  tme_model_error_clear();
  job = new_job(640, 128);
  fill_moving(job);
  run_job(job);
endtask

task check_marked_count(tme_job job);
  logic [31:0] info;
  int unsigned seen = 0;
  foreach (job.records[i]) seen += job.records[i].header.marked;
  apb_read(RegDoneInfo, info);
  if (info[15:0] == job.tag && info[31:16] != seen) begin
    tb_fail($sformatf("DONE_INFO counts %0d marked CTUs, the records %0d", info[31:16], seen));
  end
  if (seen != tme_model_marked_count()) begin
    tb_fail($sformatf("%0d marked CTUs, the model gives %0d", seen, tme_model_marked_count()));
  end
  if (seen == 0) tb_fail("no CTU was marked");
  $display("job %0d: %0d of %0d CTUs marked", job.tag, seen, job.ctus());
endtask

// A strip burst fails with a response 3,000 cycles late; one CTU row, so every strip row
// is read exactly once and the failing burst's range names only that read
task test_read_error_late();
  tme_job job;
  setup_tables();
  job = new_job(640, 64);
  fill_moving(job);
  dram_plain(24);
  dram.arm_timed_error(IdStripL0, 150, AxiRespSlverr, 3000);
  dram.arm_timed_error(IdStripL0, 200, AxiRespDecerr, 200);
  run_job(job);
  check_marked_count(job);
  if (dram.timed_armed.size() != 0) tb_fail("an armed read error never fired");
endtask

// Source rows fail in one CTU (SLVERR) and another (DECERR)
task test_read_error_source();
  tme_job job;
  int unsigned lo;
  setup_tables();
  job = new_job(384, 128);
  fill_moving(job);
  lo = job.src_base + 10 * job.src_stride + 64 * 2;
  add_read_error(lo, lo + 64, AxiRespSlverr);
  lo = job.src_base + 100 * job.src_stride + 64 * 4;
  add_read_error(lo, lo + 16, AxiRespDecerr);
  dram_busy();
  run_job(job);
  check_marked_count(job);
endtask

// A write error response is reported and the job goes on; the memory model stores the data
// anyway, so the field still compares
task test_write_error();
  tme_job job;
  logic [31:0] status;
  setup_tables();
  job = new_job(256, 128);
  fill_moving(job);
  dram.write_error_ranges.push_back('{job.fout_base + 2 * job.fout_stride,
                                    job.fout_base + 2 * job.fout_stride + 16, AxiRespSlverr});
  apb_write(RegIntEnable, 1 << IntWriteError);
  run_job(job);
  apb_read(RegIntStatus, status);
  if (!status[IntWriteError]) tb_fail("INT_STATUS.write-error not set after a SLVERR on B");
  if (!bench.irq) tb_fail("irq_o low with the write error enabled");
  apb_write(RegIntStatus, 1 << IntWriteError);
  dram.write_error_ranges.delete();
  job = new_job(256, 128);
  fill_moving(job);
  run_job(job);
  apb_read(RegIntStatus, status);
  if (status[IntWriteError]) tb_fail("INT_STATUS.write-error set again without an error");
endtask
