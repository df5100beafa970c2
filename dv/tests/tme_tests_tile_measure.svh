// Target measurements on tiles: throughput at both tiles of an 8K-wide picture, and reference reads

// The tiles of a picture, one job each, on the buffers of the first. Each job writes a field of
// its own, so that every job's field is checked whole against the model.
function void tile_jobs(tme_job picture, int unsigned split, output tme_job tiles[2]);
  tiles[0] = picture;
  tiles[1] = new picture;
  tiles[1].records.delete();
  tiles[1].tag = next_tag++;
  tiles[0].tile_first = 0;
  tiles[0].tile_cols = split;
  tiles[1].tile_first = split;
  tiles[1].tile_cols = 0;
  tiles[1].fout_base = layout.alloc($sformatf("field out %0d", tiles[1].tag),
                                    tiles[1].block_rows() * tiles[1].fout_stride, 1);
endfunction

// Cycles per CTU of a job from its push to its last record
function real job_cycles_per_ctu(tme_job job);
  if (job.records.size() != job.ctus() || job.ctus() == 0) return 0.0;
  return real'(job.records[job.ctus()-1].last_cycle - job.push_cycle) / job.ctus();
endfunction

// Runs both tiles of a 7680-wide picture of two CTU rows one after the other and reports the
// worse. The target is judged unless +no_target asks for the figure alone, as on a build whose
// rings wait at a tile-row change.
task measure_tiles(string what, tme_job picture, int unsigned target);
  tme_job tiles[2];
  real per_ctu[2];
  real worse;
  bit judged = !$test$plusargs("no_target");
  tile_jobs(picture, 60, tiles);
  foreach (tiles[t]) begin
    run_job(tiles[t]);
    per_ctu[t] = job_cycles_per_ctu(tiles[t]);
    if (per_ctu[t] == 0.0) begin
      tb_fail($sformatf("%s: tile %0d gave %0d of %0d records", what, t, tiles[t].records.size(),
                        tiles[t].ctus()));
      return;
    end
    $display("%s: tile %0d, CTU columns %0d to %0d, %0d CTUs in %0d cycles, %0.1f cycles per CTU",
             what, t, 60 * t, 60 * t + 59, tiles[t].ctus(),
             tiles[t].records[tiles[t].ctus()-1].last_cycle - tiles[t].push_cycle, per_ctu[t]);
  end
  worse = per_ctu[0] > per_ctu[1] ? per_ctu[0] : per_ctu[1];
  $display("%s: worse tile %0d, %0.1f cycles per CTU, target %0d%s", what,
           per_ctu[0] > per_ctu[1] ? 0 : 1, worse, target, judged ? "" : " (reported, not judged)");
  if (judged && worse > target) begin
    tb_fail($sformatf("%s: %0.1f cycles per CTU on the worse tile misses the target of %0d", what,
                      worse, target));
  end
endtask

// One reference and the two-step program at read latency 64, with refinement under +refine
task test_tile_throughput();
  tme_job job;
  write_lambda_table();
  write_program(0, program_two_step());
  dram_plain(64);
  job = new_job(7680, 128, 0, TbCfg.SampleBits == 10);
  job.budget = (1 << BudgetBits) - 1;
  fill_moving(job, 16, 2);
  if (!$test$plusargs("max_cycles")) watchdog_limit = 4_000_000;
  measure_tiles(refine_jobs ? "tile throughput with refinement" : "tile throughput", job,
                TbCfg.Lanes == 2 ? 3100 : 12500);
endtask

// Two 10-bit references with refinement and bi-prediction at the read latency of +latency,
// against the CTU period of 4K60
task test_tile_latency();
  tme_job job;
  int unsigned latency = 64;
  void'($value$plusargs("latency=%d", latency));
  write_lambda_table();
  write_program(0, program_two_step());
  dram_plain(latency);
  job = new_job(7680, 128, 0, TbCfg.SampleBits == 10);
  job.budget = (1 << BudgetBits) - 1;
  job.refine = 1;
  fill_moving(job, 16, 2);
  if (TbCfg.Lanes == 2) add_second_reference(job);
  job.bi = TbCfg.Bi;
  if (!$test$plusargs("max_cycles")) watchdog_limit = 4_000_000;
  measure_tiles($sformatf("tile latency %0d, %0d references%s", latency, job.num_refs,
                          job.bi ? " with bi-prediction" : ""), job,
                TbCfg.Lanes == 2 ? 3137 : 12549);
endtask

// L0 strip bytes per interior CTU of each tile. Interior CTUs lie away from the tile's first and
// last columns, and their windows lie inside the picture vertically. The reads of one strip form
// one visit per CTU row, in rising sample rows, and a visit belongs to the CTU row whose window
// starts at its first row; CTU c fetches strip c + RX / 64.
task test_tile_reference_reads();
  tme_job picture;
  tme_job tiles[2];
  int unsigned strip_bytes;
  int unsigned first_strip = TbCfg.RangeX / 64;
  int unsigned split = 12;
  real worse = 0;
  setup_tables();
  write_program(0, program_two_step());
  dram_plain(64);
  picture = new_job(1536, 384);
  fill_moving(picture);
  strip_bytes = 64 * picture.bps() * (2 * TbCfg.RangeY + 71);
  tile_jobs(picture, split, tiles);
  foreach (tiles[t]) begin
    longint unsigned bytes[int][int];
    int last_row[int];
    int visit_row[int];
    int first_col = t == 0 ? 0 : split;
    int last_col = t == 0 ? split - 1 : int'(picture.ctu_cols()) - 1;
    real sum = 0;
    real most = 0;
    int interior = 0;
    dram.clear_statistics();
    dram.log_reads = 1;
    run_job(tiles[t]);
    dram.log_reads = 0;

    foreach (dram.ar_log[i]) begin
      int unsigned offset;
      int strip;
      int row;
      if (dram.ar_log[i].id != IdStripL0) continue;
      offset = dram.ar_log[i].addr - picture.ref_base[0];
      strip = (offset % picture.ref_stride[0]) / (64 * picture.bps());
      row = offset / picture.ref_stride[0];
      if (!last_row.exists(strip) || row < last_row[strip]) begin
        visit_row[strip] = row == 0 ? -1 : (row + int'(TbCfg.RangeY) + 3) / 64;
      end
      last_row[strip] = row;
      bytes[visit_row[strip]][strip] += dram.ar_log[i].bytes;
    end

    for (int cy = 0; cy < int'(picture.ctu_rows()); cy++) begin
      if (64 * cy - int'(TbCfg.RangeY) - 3 < 0 ||
          64 * cy + 63 + int'(TbCfg.RangeY) + 4 > int'(picture.height) - 1) begin
        continue;
      end
      for (int cx = first_col + 1; cx < last_col && cx + int'(first_strip) < int'(picture.ctu_cols());
           cx++) begin
        int strip = cx + int'(first_strip);
        real ratio = bytes.exists(cy) && bytes[cy].exists(strip) ?
            real'(bytes[cy][strip]) / strip_bytes : 0.0;
        sum += ratio;
        interior++;
        if (ratio > most) most = ratio;
      end
    end
    if (interior == 0) begin
      tb_fail($sformatf("tile %0d has no interior CTU", t));
      return;
    end
    $display("reference reads: tile %0d, %0d interior CTUs, %0.3f strips per CTU on average, %0.3f at most",
             t, interior, sum / interior, most);
    if (sum / interior > worse) worse = sum / interior;
  end
  $display("reference reads: worse tile %0.3f strips per interior CTU, target 1.15", worse);
  if (worse > 1.15) begin
    tb_fail($sformatf("%0.3f strips per interior CTU misses the target of 1.15", worse));
  end
endtask
