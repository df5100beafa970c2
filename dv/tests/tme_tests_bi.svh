// Bi-prediction over two references

// Two references of a moving picture with the metric and clip drawn at random
function tme_job new_bi_job(int unsigned width, int unsigned height, bit bit10, bit amp,
                            bit refine);
  tme_job job = new_job(width, height, 0, bit10);
  job.amp = amp;
  job.refine = refine;
  job.metric = rng.below(2);
  job.clip = rng.chance(50) ? rng.range(1, 255) : 0;
  fill_moving(job, 1 + rng.below(20), rng.below(6));
  add_second_reference(job, 1 + rng.below(12));
  job.bi = 1;
  return job;
endfunction

// Every mix of depth, AMP and refinement, with random programs, tables and memory timing
task test_bi_random();
  tme_job held[$];
  write_lambda_table(1);
  for (int unsigned p = 0; p < NumPrograms; p++) write_program(p, random_program(6));
  for (int n = 0; n < 8; n++) begin
    tme_job job = new_bi_job(8 * (1 + rng.below(24)), 8 * (1 + rng.below(16)), n[0], n[1], n[2]);
    job.range_x = 1 + rng.below(TbCfg.RangeX);
    job.range_y = 1 + rng.below(TbCfg.RangeY);
    job.budget = rng.chance(20) ? 1 + rng.below(400) : 400 + rng.below(8000);
    job.program_index = rng.below(NumPrograms);
    job.tscale[0] = rng.range(-512, 512);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 0, 63);
    if (rng.chance(50)) dram_busy();
    else dram_plain(4 + rng.below(60));
    sink.ready_pct = rng.chance(50) ? 100 : 30 + rng.below(70);
    push_job(job);
    held.push_back(job);
    if (held.size() == 2) begin
      finish_job(held[1]);
      held.delete();
    end
  end
  if (held.size() > 0) finish_job(held[0]);
endtask

// One bad row in one lane's strip marks the CTUs whose window holds it, and their bi-prediction
// entries carry no result; the other lane reads cleanly
task test_bi_read_error();
  for (int lane = 1; lane >= 0; lane--) begin
    tme_job job;
    int unsigned lo;
    int unsigned marked = 0;
    setup_tables();
    job = new_bi_job(640, 128, lane == 0, 1, 1);
    lo = job.ref_base[lane] + (60 + 40 * lane) * job.ref_stride[lane] + 64 * 3 * job.bps();
    add_read_error(lo, lo + 64);
    dram.error_log.delete();
    run_job(job);
    check_marked_count(job);
    foreach (job.records[r]) begin
      if (!job.records[r].header.marked) continue;
      marked++;
      if (!job.records[r].header.strip_err) begin
        tb_fail($sformatf("record %0d is marked without the strip error flag", r));
      end
    end
    if (marked == job.ctus()) tb_fail("every CTU is marked, so no bi-prediction entry was checked");
    foreach (dram.error_log[i]) begin
      if (dram.error_log[i].id != (lane ? IdStripL1 : IdStripL0)) begin
        tb_fail($sformatf("an error response on ID %0d, only lane %0d's strip was to fail",
                          dram.error_log[i].id, lane));
      end
    end
    dram.error_ranges.delete();
    tme_model_error_clear();
  end
endtask

// A sink that stalls only inside the bi-prediction entries of each record
task test_bi_backpressure();
  int unsigned first_bi = 3 + TbCfg.Lanes * TbCfg.PusPerLane;
  setup_tables();
  for (int n = 0; n < 3; n++) begin
    tme_job job = new_bi_job(192 + 64 * n, 128, n == 1, n != 2, n != 0);
    sink.slow_from_beat = first_bi + 20 * n;
    sink.slow_ready_pct = 5 + 10 * n;
    sink.stall_max = n == 2 ? 2000 : 0;
    sink.stall_pct = n == 2 ? 1 : 0;
    if (n == 1) dram_busy();
    else dram_plain(24);
    run_job(job);
  end
  sink.slow_from_beat = 0;
  sink.stall_max = 0;
  sink.stall_pct = 0;

  // The same pictures with a ready sink
  begin
    tme_job job = new_bi_job(256, 128, 1, 1, 1);
    dram_plain(24);
    run_job(job);
  end
endtask

// Aborts while bi-prediction runs: inside the bi entries of a record, right after a record while
// the next CTU's bi-prediction runs, and at a random time; the next job runs whole
task test_bi_abort();
  int unsigned first_bi = 3 + TbCfg.Lanes * TbCfg.PusPerLane;
  setup_tables();
  for (int n = 0; n < 3; n++) begin
    tme_job job = new_bi_job(320, 128, n == 1, 1, n != 2);
    tme_job next;
    dram_plain(40);
    if (n == 0) begin
      sink.slow_from_beat = first_bi;
      sink.slow_ready_pct = 5;
    end
    push_job(job);
    case (n)
      0: begin
        while (sink.beats_received < first_bi + 30) @(bench.tick);
      end
      1: begin
        while (job.records.size() < 1) @(bench.tick);
      end
      default: begin
        while (job.records.size() < 2) @(bench.tick);
        repeat (rng.below(3000)) @(bench.tick);
      end
    endcase
    abort_write(job.tag);
    job.aborted = 1;
    wait_abort_done(job.tag, 1);
    sink.slow_from_beat = 0;
    finish_job(job);
    $display("bi job %0d aborted after %0d of %0d records", job.tag, job.records.size(),
             job.ctus());
    if (job.records.size() == job.ctus()) tb_fail("the abort stopped no record");
    next = new_bi_job(192, 128, n != 1, 1, 1);
    run_job(next);
  end
endtask
