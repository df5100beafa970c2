// Record spacing against the budget and the drain bound

// Step 1 is a rate-1 hexagon 49 samples wide and 33 high. By the cycle costs of the
// specification the program needs 7,026 search cycles per lane and CTU at one cycle per
// candidate and 26,904 at four, and the two-step program needs 1,282 and 4,024.
function tme_program program_long_search();
  tme_program p;
  p.push_back(step(SrcZero, 1, 24, 16, 8));
  p.push_back(step(SrcPrior, 1, 4, 4, 0, 0, 0, 1));
  return p;
endfunction

// The jobs whose records lie furthest apart: a whole picture two CTUs wide, whose searches wait
// for the line-buffer writes of the row above, and a one-column tile with every strip of its
// refinement window inside the picture, which waits for ring slots at every tile-row change.
// The period check adds a picture ten CTUs wide, which waits for neither.
function void drain_jobs(ref tme_job jobs[$], input int unsigned budget, input bit wide = 0);
  int unsigned side = TbCfg.RangeX / 64 + 1;
  tme_job job;
  jobs.delete();
  job = new_job(128, 256, 0, TbCfg.SampleBits == 10);
  jobs.push_back(job);
  job = new_job(64 * (2 * side + 1), 384, 0, TbCfg.SampleBits == 10);
  job.tile_first = side;
  job.tile_cols = 1;
  jobs.push_back(job);
  if (wide) jobs.push_back(new_job(640, 192, 0, TbCfg.SampleBits == 10));
  foreach (jobs[i]) begin
    jobs[i].budget = budget;
    jobs[i].refine = 1;
    fill_moving(jobs[i], 16, 2);
    if (TbCfg.Lanes == 2) add_second_reference(jobs[i]);
    jobs[i].bi = TbCfg.Bi;
  end
endfunction

// Budgets from one cycle to above the long program's need, with refinement and, in the large
// builds, two 10-bit references and bi-prediction. The environment checks every record against
// the bound, and the test makes sure that the check applied to each one.
task test_drain_bound();
  int unsigned budgets[3];
  write_lambda_table();
  write_program(0, program_long_search());
  dram_plain(64);
  budgets = TbCfg.Lanes == 2 ? '{1, 1282, 8000} : '{1, 4024, 28000};
  watchdog_limit = 20_000_000;
  foreach (budgets[b]) begin
    tme_job jobs[$];
    drain_jobs(jobs, budgets[b]);
    foreach (jobs[i]) begin
      int unsigned stops = 0;
      run_job(jobs[i]);
      foreach (jobs[i].records[r]) stops += jobs[i].records[r].header.budget_stop != 0;
      $display("budget %0d: %0d of %0d records stopped at the budget, drain bound %0d",
               budgets[b], stops, jobs[i].ctus(), TbCfg.DrainBound);
      if (jobs[i].spacings != jobs[i].ctus()) begin
        tb_fail($sformatf("the drain bound was checked on %0d of %0d records", jobs[i].spacings,
                          jobs[i].ctus()));
      end
      if (b == budgets.size() - 1 && stops != 0) tb_fail("a CTU stopped above the program's need");
      if (b < budgets.size() - 1 && stops != jobs[i].ctus()) tb_fail("a CTU ran within the budget");
    end
  end
endtask

// With the smallest budget every record after a job's first must arrive within the CTU period
// of 4K60 (large builds) or 1080p60 (small build)
task test_drain_period();
  int unsigned period = TbCfg.Lanes == 2 ? 3137 : 12549;
  tme_job jobs[$];
  write_lambda_table();
  write_program(0, program_long_search());
  dram_plain(64);
  watchdog_limit = 20_000_000;
  drain_jobs(jobs, 1, 1);
  foreach (jobs[i]) begin
    run_job(jobs[i]);
    $display("budget 1: records at most %0d cycles apart, period %0d", jobs[i].worst_spacing,
             period);
    if (jobs[i].spacings != jobs[i].ctus()) begin
      tb_fail($sformatf("the record spacing was measured on %0d of %0d records",
                        jobs[i].spacings, jobs[i].ctus()));
    end
    if (jobs[i].worst_spacing > period) begin
      tb_fail($sformatf("records %0d cycles apart with a budget of 1 miss the period of %0d",
                        jobs[i].worst_spacing, period));
    end
  end
endtask
