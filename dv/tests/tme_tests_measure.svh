// Target measurements: throughput, reference reads and accuracy

// Two CTU rows of a 3840-wide picture, two-step program, 64 cycles of read latency
task test_measure_throughput();
  tme_job job;
  real per_ctu;
  int unsigned target = TbCfg.Lanes == 2 ? 3100 : 12500;
  write_lambda_table();
  write_program(0, program_two_step());
  dram_plain(64);
  job = new_job(3840, 128, 0, TbCfg.SampleBits == 10);
  job.budget = (1 << BudgetBits) - 1;
  fill_moving(job, 16, 2);
  watchdog_limit = 40_000_000;
  run_job(job);
  if (job.records.size() != job.ctus()) return;
  per_ctu = real'(job.records[job.ctus()-1].last_cycle - job.push_cycle) / job.ctus();
  $display("throughput: %0d CTUs in %0d cycles, %0.1f cycles per CTU, target %0d", job.ctus(),
           job.records[job.ctus()-1].last_cycle - job.push_cycle, per_ctu, target);
  if (per_ctu > target) begin
    tb_fail($sformatf("throughput %0.1f cycles per CTU misses the target of %0d", per_ctu, target));
  end
endtask

// Strip bytes per interior CTU, from the L0 read log: a row of CTUs is the run of strip
// reads that starts at strip 0. +width widens the picture, and at 1536 its 144 CTUs carry the
// 7-bit CTU counters of the source and field walks past their wrap.
task test_measure_reference_reads();
  tme_job job;
  int unsigned width = 512;
  int unsigned strip_bytes;
  int unsigned first_strip = TbCfg.RangeX / 64;
  longint unsigned bytes[int][int];
  longint unsigned total = 0;
  int row = 0;
  int last_strip = -1;
  real sum = 0;
  real worst = 0;
  int interior = 0;
  setup_tables();
  write_program(0, program_two_step());
  dram_plain(64);
  void'($value$plusargs("width=%d", width));
  job = new_job(width, 384);
  fill_moving(job);
  strip_bytes = 64 * job.bps() * (2 * TbCfg.RangeY + 71);
  dram.clear_statistics();
  dram.log_reads = 1;
  run_job(job);
  dram.log_reads = 0;

  foreach (dram.ar_log[i]) begin
    int unsigned offset;
    int strip;
    if (dram.ar_log[i].id != IdStripL0) continue;
    offset = dram.ar_log[i].addr - job.ref_base[0];
    strip  = (offset % job.ref_stride[0]) / (64 * job.bps());
    if (strip == 0 && last_strip > int'(first_strip)) row++;
    last_strip = strip;
    bytes[row][strip] += dram.ar_log[i].bytes;
    total += dram.ar_log[i].bytes;
  end
  if (row + 1 != int'(job.ctu_rows())) begin
    tb_fail($sformatf(
            "the L0 reads form %0d rows of strips, the picture has %0d CTU rows",
            row + 1,
            job.ctu_rows()
            ));
  end

  // Interior: not the first CTU of a row, and the window rows all inside the picture
  for (int cy = 0; cy < int'(job.ctu_rows()); cy++) begin
    if (64 * cy - int'(TbCfg.RangeY) - 3 < 0 ||
          64 * cy + 63 + int'(TbCfg.RangeY) + 4 > int'(job.height) - 1) begin
      continue;
    end
    for (int cx = 1; cx + int'(first_strip) < int'(job.ctu_cols()); cx++) begin
      real ratio = bytes.exists(
          cy
      ) && bytes[cy].exists(
          cx + first_strip
      ) ? real'(bytes[cy][cx+first_strip]) / strip_bytes : 0.0;
      sum += ratio;
      interior++;
      if (ratio > worst) worst = ratio;
    end
  end
  if (interior == 0) begin
    tb_fail("the picture has no interior CTU");
    return;
  end
  $display("reference reads: %0d interior CTUs, %0.3f strips per CTU on average, %0.3f at most",
           interior, sum / interior, worst);
  $display("reference reads: %0d L0 bytes in all, %0.3f strips per CTU over the picture", total,
           real'(total) / strip_bytes / job.ctus());
  if (sum / interior > 1.15) begin
    tb_fail($sformatf("%0.3f strips per interior CTU misses the target of 1.15", sum / interior));
  end
endtask

// NumPy content with known quarter-sample motion per 16x16 block. The content seed is the
// simulator seed modulo 1000 unless +content_seed lists the seeds, and with several pictures the
// target applies to their pooled 16x16 PUs rather than to each picture.
task test_measure_accuracy();
  int unsigned seeds[$];
  tme_program steps;
  int unsigned hits = 0;
  int unsigned blocks = 0;
  int metric = 0;
  int clip = 0;
  string list;
  string names;
  void'($value$plusargs("metric=%d", metric));
  void'($value$plusargs("clip=%d", clip));
  if ($value$plusargs("content_seed=%s", list)) begin
    if (!parse_seeds(list, seeds)) begin
      tb_fail($sformatf("+content_seed=%s is not a comma-separated list of seeds", list));
      return;
    end
  end else begin
    seeds.push_back(seed % 1000);
  end

  write_lambda_table();
  steps.push_back(step(SrcZero, 1, 48, 48, 0));
  steps.push_back(step(SrcPrior, 1, 2, 2, 0));
  steps.push_back(step(SrcMvp, 2, 4, 4, 2, 0, 0, 1));
  write_program(0, steps);
  watchdog_limit = 60_000_000 * longint'(seeds.size());

  foreach (seeds[i]) begin
    int unsigned picture_hits;
    int unsigned picture_blocks;
    bit measured;
    if (seeds.size() > 1) $display("accuracy: picture %0d, content seed %0d", i + 1, seeds[i]);
    measure_picture(seeds[i], metric, clip, measured, picture_hits, picture_blocks);
    if (!measured) return;
    if (seeds.size() > 1) begin
      $display("accuracy: picture %0d: %0d of %0d 16x16 PUs with the true MV, %0.1f%%", i + 1,
               picture_hits, picture_blocks,
               picture_blocks ? 100.0 * picture_hits / picture_blocks : 0.0);
    end
    hits += picture_hits;
    blocks += picture_blocks;
    names = {names, i ? ", " : "", $sformatf("%0d", seeds[i])};
  end

  $display("accuracy: %0d of %0d 16x16 PUs with the true MV, %0.1f%%, target 95%% (%s, clip %0d)",
           hits, blocks, blocks ? 100.0 * hits / blocks : 0.0,
           refine_jobs ? (metric ? "SAD decides" : "SATD decides") : "integer search only", clip);
  if (seeds.size() == 1) $display("accuracy: content seed %0d", seeds[0]);
  else $display("accuracy: pooled over %0d pictures, content seeds %s", seeds.size(), names);
  if (blocks == 0 || 100 * hits < 95 * blocks) begin
    tb_fail($sformatf("accuracy %0.1f%% misses the target of 95%%",
                      blocks ? 100.0 * hits / blocks : 0.0));
  end
endtask

// Seeds of +content_seed, such as 101,102,103,104
function bit parse_seeds(string list, ref int unsigned seeds[$]);
  string digits;
  for (int i = 0; i <= list.len(); i++) begin
    if (i < list.len() && list[i] >= "0" && list[i] <= "9") begin
      digits = {digits, list.substr(i, i)};
    end else if ((i == list.len() || list[i] == ",") && digits.len() > 0 && digits.len() < 10) begin
      seeds.push_back(digits.atoi());
      digits = "";
    end else begin
      return 0;
    end
  end
  return 1;
endfunction

// One picture of the accuracy content as one job, with its hits and 16x16 PUs
task measure_picture(int unsigned content_seed, int metric, int clip, output bit measured,
                     output int unsigned hits, output int unsigned blocks);
  string dir;
  string prefix;
  tme_job job;
  int fd;
  int true_x[int];
  int true_y[int];
  int unsigned width = 256;
  int unsigned height = 128;
  measured = 0;
  hits = 0;
  blocks = 0;
  if (!$value$plusargs("content_dir=%s", dir)) dir = "build/content";
  prefix = $sformatf("%s/accuracy_%0dx%0d_s%0d", dir, width, height, content_seed);
  if ($system(
          $sformatf(
              "python3 dv/content/accuracy.py --width %0d --height %0d --seed %0d --out %s",
              width,
              height,
              content_seed,
              prefix
          )
      ) != 0) begin
    tb_fail("making the accuracy content failed");
    return;
  end

  job = new_job(width, height);
  job.budget = (1 << BudgetBits) - 1;
  job.metric = metric;
  job.clip = clip;
  if (!content.load_raw({prefix, "_ref.y"}, 0, width * height, job.ref_base[0], job.ref_stride[0],
                        1, width, height) ||
      !content.load_raw({prefix, "_src.y"}, 0, width * height, job.src_base, job.src_stride, 1,
                        width, height)) begin
    tb_fail({"cannot load the pictures of ", prefix});
    return;
  end
  content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 30, 30);

  // True motion, one line per block: bx by mv_x mv_y in quarter samples
  fd = $fopen({prefix, "_mv.txt"}, "r");
  if (fd == 0) begin
    tb_fail({"cannot open ", prefix, "_mv.txt"});
    return;
  end
  while (!$feof(
      fd
  )) begin
    int bx;
    int by;
    int mv_x;
    int mv_y;
    if ($fscanf(fd, "%d %d %d %d\n", bx, by, mv_x, mv_y) == 4) begin
      true_x[by*1024+bx] = mv_x;
      true_y[by*1024+bx] = mv_y;
    end
  end
  $fclose(fd);

  run_job(job);
  foreach (job.records[r]) begin
    header_t h = job.records[r].header;
    int record = int'(h.cy * job.ctu_cols() + h.cx);
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        int gx = 4 * h.cx + bx;
        int gy = 4 * h.cy + by;
        entry_fields_t e;
        if (16 * gx + 16 > int'(width) || 16 * gy + 16 > int'(height)) continue;
        if (!true_x.exists(gy * 1024 + gx)) begin
          tb_fail($sformatf("no true MV for block (%0d,%0d)", gx, gy));
          continue;
        end
        e = decode_entry(job.records[r].beats[3+pu16_index(bx, by)]);
        blocks++;
        if (e.mv_x == true_x[gy*1024+gx] && e.mv_y == true_y[gy*1024+gx]) begin
          hits++;
        end else if (!job.refine) begin
          $display("accuracy miss: block (%0d,%0d) true (%0d,%0d) found (%0d,%0d)", gx, gy,
                   true_x[gy*1024+gx], true_y[gy*1024+gx], e.mv_x, e.mv_y);
        end else begin
          report_refine_miss(record, pu16_index(bx, by), gx, gy, true_x[gy*1024+gx],
                             true_y[gy*1024+gx], e, metric ? "SAD" : "SATD");
        end
      end
    end
  end
  measured = 1;
endtask

// Refinement miss with the MV after each step and the deciding metric and cost at the true MV
// and at the winner. The half step reaches 3 quarter samples from the integer best and the
// quarter step 1 from the half-sample winner, which tells us the step that lost the true MV.
task report_refine_miss(int record, int pu, int gx, int gy, int true_mv_x, int true_mv_y,
                        entry_fields_t found, string metric_name);
  int int_x;
  int int_y;
  int half_x;
  int half_y;
  int unsigned true_metric;
  int unsigned true_cost;
  int unsigned found_metric;
  int unsigned found_cost;
  string step_lost;
  string decided;

  if (!tme_model_refine_trace(
          record, 0, pu, int_x, int_y, half_x, half_y
      ) || !tme_model_refine_cost(
          record, 0, pu, true_mv_x, true_mv_y, true_metric, true_cost
      ) || !tme_model_refine_cost(
          record, 0, pu, found.mv_x, found.mv_y, found_metric, found_cost
      )) begin
    tb_fail($sformatf("the model has no refinement of block (%0d,%0d)", gx, gy));
    return;
  end
  if (found_cost != found.cost) begin
    tb_fail($sformatf(
            "block (%0d,%0d) costs %0d at (%0d,%0d) in the model, %0d in the record",
            gx,
            gy,
            found_cost,
            found.mv_x,
            found.mv_y,
            found.cost
            ));
  end

  if (magnitude(true_mv_x - int_x) > 3 || magnitude(true_mv_y - int_y) > 3)
    step_lost = "integer search";
  else if (magnitude(true_mv_x - half_x) > 1 || magnitude(true_mv_y - half_y) > 1)
    step_lost = "half step";
  else step_lost = "quarter step";
  if (true_cost == found_cost) decided = "tie, tracker order decides";
  else if (true_cost < found_cost) decided = "true position cheaper but not evaluated";
  else decided = "no tie";

  $display("accuracy miss: block (%0d,%0d) true (%0d,%0d) integer (%0d,%0d) half (%0d,%0d) %s", gx,
           gy, true_mv_x, true_mv_y, int_x, int_y, half_x, half_y,
           $sformatf(
               "quarter (%0d,%0d), %s %0d cost %0d at the true MV, %0d cost %0d at the winner, %s",
               found.mv_x, found.mv_y, metric_name, true_metric, true_cost, found_metric,
               found_cost, {"lost in the ", step_lost, ", ", decided}));
endtask

function int magnitude(int v);
  return v < 0 ? -v : v;
endfunction

// Two 10-bit references with refinement at rising read latency, against the CTU period of
// 4K60. Two CTU rows of a 3840-wide picture at each latency, and with +bi bi-prediction too.
task test_measure_latency();
  int unsigned latencies[2] = '{64, 200};
  int unsigned period = TbCfg.Lanes == 2 ? 3137 : 12549;
  write_lambda_table();
  write_program(0, program_two_step());
  foreach (latencies[i]) begin
    tme_job job;
    real per_ctu;
    dram_plain(latencies[i]);
    job = new_job(3840, 128, 0, TbCfg.SampleBits == 10);
    job.budget = (1 << BudgetBits) - 1;
    job.refine = 1;
    fill_moving(job, 16, 2);
    if (TbCfg.Lanes == 2) add_second_reference(job);
    job.bi = TbCfg.Bi && $test$plusargs("bi");
    watchdog_limit = 40_000_000;
    run_job(job);
    if (job.records.size() != job.ctus()) return;
    per_ctu = real'(job.records[job.ctus()-1].last_cycle - job.push_cycle) / job.ctus();
    $display("latency %0d: %0d references%s, %0.1f cycles per CTU, period %0d", latencies[i],
             job.num_refs, job.bi ? " with bi-prediction" : "", per_ctu, period);
    if (per_ctu > period) begin
      tb_fail($sformatf("%0.1f cycles per CTU at read latency %0d misses the period of %0d",
                        per_ctu, latencies[i], period));
    end
  end
endtask
