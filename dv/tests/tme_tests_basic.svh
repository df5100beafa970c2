// Pictures, sizes and content

task test_basic_sizes();
  int unsigned sizes[4][2] = '{'{64, 64}, '{128, 128}, '{320, 64}, '{192, 192}};
  tme_job held[$];
  setup_tables();
  foreach (sizes[i]) begin
    tme_job job = new_job(sizes[i][0], sizes[i][1]);
    fill_moving(job);
    if (i == 2) dram_busy();
    else dram_plain(8 + 20 * i);
    run_job(job);
  end

  // Two jobs queued back to back
  dram_plain(24);
  for (int i = 0; i < 2; i++) begin
    tme_job job = new_job(128, 64);
    fill_moving(job, 20);
    push_job(job);
    held.push_back(job);
  end
  finish_job(held[1]);
endtask

// Bottom CTU row of a 1080-line picture, 56 rows high, with a step whose whole window lies
// below and left of the picture
task test_bottom_row_outside();
  tme_program outside;
  tme_job job;
  outside.push_back(step(SrcZero, 1, 2, 2, 0, -60, 60, 1));
  write_lambda_table();
  write_program(0, outside);
  write_program(1, program_small());
  job = new_job(128, 1080);
  fill_moving(job, 8);
  run_job(job);

  // Every candidate of the bottom row lies wholly below the picture
  foreach (job.records[r]) begin
    if (job.records[r].header.cy == job.ctu_rows() - 1 && !job.records[r].header.marked) begin
      for (int p = 0; p < TbCfg.PusPerLane; p++) begin
        entry_fields_t e = decode_entry(job.records[r].beats[3+p]);
        if (e.valid && 64 * (job.ctu_rows() - 1) + e.mv_y / 4 < job.height) begin
          tb_fail($sformatf(
                  "bottom-row PU %0d has MV y %0d, which reaches into the picture", p, e.mv_y));
        end
      end
    end
  end

  job = new_job(128, 1080);
  job.program_index = 1;
  fill_moving(job, 8);
  run_job(job);
endtask

task test_width_not_multiple();
  int unsigned sizes[4][2] = '{'{72, 64}, '{200, 136}, '{136, 72}, '{328, 40}};
  setup_tables();
  foreach (sizes[i]) begin
    tme_job job = new_job(sizes[i][0], sizes[i][1]);
    fill_moving(job);
    dram_plain(8 + 16 * i);
    run_job(job);
  end
endtask

task test_small_pictures();
  int unsigned sizes[9][2] = '{
      '{8, 8},
      '{16, 8},
      '{8, 16},
      '{24, 40},
      '{56, 56},
      '{64, 8},
      '{8, 64},
      '{72, 8},
      '{8, 72}
  };
  tme_job held[$];
  setup_tables();
  foreach (sizes[i]) begin
    tme_job job = new_job(sizes[i][0], sizes[i][1]);
    fill_moving(job, 6);
    push_job(job);
    held.push_back(job);
    if (held.size() == 3) begin
      finish_job(held[2]);
      held.delete();
    end
  end
  if (held.size() > 0) finish_job(held[held.size()-1]);
endtask

// Narrow pictures, where the row above is still being written when a CTU starts
task test_narrow_backpressure();
  int unsigned widths[4] = '{64, 128, 192, 256};
  setup_tables();
  foreach (widths[i]) begin
    tme_job job = new_job(widths[i], 256);
    fill_moving(job, 10);
    sink.ready_pct = 20 + rng.below(60);
    sink.stall_max = 400;
    sink.stall_pct = 2;
    dram_plain(8 + rng.below(40));
    run_job(job);
  end
endtask

// Every candidate ties
task test_flat_content();
  int unsigned values[3][2] = '{'{128, 128}, '{100, 140}, '{0, 255}};
  setup_tables();
  foreach (values[i]) begin
    tme_job job = new_job(192, 128);
    content.fill_flat(job.ref_base[0], job.ref_stride[0], 1, job.width, job.height, values[i][0]);
    content.fill_flat(job.src_base, job.src_stride, 1, job.width, job.height, values[i][1]);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 10 + 10 * i,
                    30 + 10 * i);
    run_job(job);
  end
endtask

// Noise inside one truncation step ties every SAD; full-range noise nearly does
task test_noise_content();
  int unsigned bands[3][2] = '{'{64, 71}, '{0, 7}, '{0, 255}};
  setup_tables();
  foreach (bands[i]) begin
    tme_job job = new_job(192, 128);
    content.fill_noise(job.ref_base[0], job.ref_stride[0], 1, job.width, job.height, bands[i][0],
                       bands[i][1]);
    content.fill_noise(job.src_base, job.src_stride, 1, job.width, job.height, bands[i][0],
                       bands[i][1]);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 0, 60);
    run_job(job);
  end
endtask

// Random programs, tables, ranges, budgets and memory timing
function tme_program random_program(int unsigned max_half);
  tme_program  p;
  int unsigned steps = 1 + rng.below(4);
  for (int unsigned s = 0; s < steps; s++) begin
    int unsigned src = s == 0 ? rng.below(4) : rng.below(5);
    int unsigned hw = rng.below(max_half + 1);
    int unsigned hh = rng.below(max_half + 1);
    int unsigned corner = rng.below((hw < hh ? hw : hh) + 1);
    p.push_back(
        step(
        src, 1 + rng.below(2), hw, hh, corner, rng.range(-8, 8), rng.range(-8, 8), s == steps - 1));
  end
  return p;
endfunction

task test_random_jobs();
  tme_job held[$];
  write_lambda_table(1);
  for (int unsigned p = 0; p < NumPrograms; p++) write_program(p, random_program(6));
  for (int n = 0; n < 8; n++) begin
    tme_job job = new_job(8 * (1 + rng.below(24)), 8 * (1 + rng.below(16)));
    job.range_x = 1 + rng.below(TbCfg.RangeX);
    job.range_y = 1 + rng.below(TbCfg.RangeY);
    job.budget = rng.chance(30) ? 1 + rng.below(400) : 400 + rng.below(8000);
    job.program_index = rng.below(NumPrograms);
    job.tscale[0] = rng.range(-512, 512);
    fill_moving(job, 1 + rng.below(24), rng.below(8));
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

// Pictures of 2160 and 720 lines, whose bottom CTU row covers fewer block rows than four
task test_field_guard(int unsigned lines);
  tme_job job;
  setup_tables();
  job = new_job(64, lines);
  fill_moving(job, 8);
  run_job(job);
endtask

// ffmpeg's moving test pattern, clean and with its noise filter
task test_testsrc_content();
  string dir;
  string files[2];
  int unsigned width = 320;
  int unsigned height = 192;
  if (!$value$plusargs("content_dir=%s", dir)) dir = "build/content";
  files[0] = $sformatf("%s/testsrc2_%0dx%0d_8.yuv", dir, width, height);
  files[1] = $sformatf("%s/testsrc2_noise_%0dx%0d_8.yuv", dir, width, height);
  if ($system($sformatf("sh dv/content/testsrc.sh %s %0d %0d 3", dir, width, height)) != 0) begin
    tb_fail("making the testsrc2 content failed");
    return;
  end
  setup_tables();
  foreach (files[i]) begin
    tme_job job = new_job(width, height);
    int unsigned frame_bytes = width * height * 3 / 2;
    if (!content.load_raw(
            files[i], 0, frame_bytes, job.ref_base[0], job.ref_stride[0], 1, width, height
        )) begin
      return;
    end
    if (!content.load_raw(
            files[i], 2, frame_bytes, job.src_base, job.src_stride, 1, width, height
        )) begin
      return;
    end
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 27, 32);
    run_job(job);
  end
endtask

// Best MVs at the right edge of the range with slow memory, so that refinement of a CTU
// needs the strip fetched for the next one
task test_slow_memory_edge();
  tme_program near_edge;
  int dx[];
  int dy[];
  write_lambda_table();
  near_edge.push_back(step(SrcZero, 1, 4, 2, 0, TbCfg.RangeX - 4, 0));
  near_edge.push_back(step(SrcPrior, 1, 2, 2, 0, 0, 0, 1));
  write_program(0, near_edge);
  for (int n = 0; n < 2; n++) begin
    tme_job job = new_job(320, 128);
    dx = new[job.block_cols() * job.block_rows()];
    dy = new[job.block_cols() * job.block_rows()];
    foreach (dx[i]) begin
      dx[i] = TbCfg.RangeX - 1 - n;
      dy[i] = n;
    end
    content.fill_texture(job.ref_base[0], job.ref_stride[0], 1, job.width, job.height);
    content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0], 1,
                       job.width, job.height, dx, dy, 1);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 24, 32);
    dram_plain(220 + 40 * n);
    run_job(job);
  end
endtask

// Second reference made from the first by a global shift, so both lanes find motion
function void add_second_reference(tme_job job, int unsigned max_shift = 6);
  int dx[];
  int dy[];
  int shift_x = rng.range(-int'(max_shift), int'(max_shift));
  int shift_y = rng.range(-int'(max_shift), int'(max_shift));
  job.num_refs = 2;
  job.ref_base[1] =
      layout.alloc($sformatf("reference L1 %0d", job.tag), job.height * job.ref_stride[1]);
  dx = new[job.block_cols() * job.block_rows()];
  dy = new[job.block_cols() * job.block_rows()];
  foreach (dx[i]) begin
    dx[i] = shift_x;
    dy[i] = shift_y;
  end
  content.fill_moved(job.ref_base[1], job.ref_stride[1], job.ref_base[0], job.ref_stride[0],
                     job.bps(), job.width, job.height, dx, dy, 1);
  job.tscale[1] = rng.range(-512, 512);
endfunction

// Both lanes at 8 and 10 bits, with and without AMP and refinement
task test_two_refs();
  setup_tables();
  for (int n = 0; n < 4; n++) begin
    tme_job job = new_job(192, 128, 0, n[0]);
    job.amp = n[1];
    job.refine = n[1] ^ n[0];
    fill_moving(job, 10);
    add_second_reference(job);
    run_job(job);
  end
endtask

// Random jobs over every job field the build has
task test_random_wide();
  tme_job held[$];
  write_lambda_table(1);
  for (int unsigned p = 0; p < NumPrograms; p++) write_program(p, random_program(6));
  for (int n = 0; n < 8; n++) begin
    tme_job job = new_job(8 * (1 + rng.below(24)), 8 * (1 + rng.below(16)), 0,
                          TbCfg.SampleBits == 10 && rng.chance(50));
    job.range_x = 1 + rng.below(TbCfg.RangeX);
    job.range_y = 1 + rng.below(TbCfg.RangeY);
    job.budget = rng.chance(30) ? 1 + rng.below(400) : 400 + rng.below(8000);
    job.program_index = rng.below(NumPrograms);
    job.tscale[0] = rng.range(-512, 512);
    job.refine = rng.chance(50);
    job.amp = TbCfg.Lanes == 2 && rng.chance(50);
    fill_moving(job, 1 + rng.below(24), rng.below(8));
    if (TbCfg.Lanes == 2 && rng.chance(60)) add_second_reference(job, 1 + rng.below(12));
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
