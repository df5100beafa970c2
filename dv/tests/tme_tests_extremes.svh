// Refinement on samples at 0 and the maximum, and the read engine at its burst limit

// Every fractional luma filter is negative at taps 0, 2, 5 and 7 and positive or zero at the
// others. A row that is bright under the positive taps and dark under the negative ones gives
// the largest first-pass sum at every phase, and its complement, which is the same 8-sample
// pattern moved by three, gives the least. Rows of the two laid out in the same pattern drive
// the second pass to both of its limits.
localparam logic [7:0] PositiveTaps = 8'b0101_1010;
localparam int unsigned ExtremeKinds = 8;

function int luma_tap(int unsigned phase, int unsigned k);
  int taps[8];
  case (phase)
    1: taps = '{-1, 4, -10, 58, 17, -5, 1, 0};
    2: taps = '{-1, 4, -11, 40, 40, -11, 4, -1};
    3: taps = '{0, 1, -5, 17, 58, -10, 4, -1};
    default: taps = '{0, 0, 0, 64, 0, 0, 0, 0};
  endcase
  return taps[k];
endfunction

function string extreme_kind_name(int unsigned kind);
  string names[ExtremeKinds] = '{"tap lattice", "tap columns", "tap rows", "single lines",
                                 "checkerboard", "edges", "single samples", "binary noise"};
  return names[kind];
endfunction

// One reference sample of a pattern at 0 and top
function int unsigned extreme_sample(int unsigned kind, int unsigned x, int unsigned y,
                                     int unsigned top);
  bit bright;
  case (kind)
    0: bright = PositiveTaps[x%8] == PositiveTaps[y%8];
    1: bright = PositiveTaps[x%8];
    2: bright = PositiveTaps[y%8];
    3: bright = (x % 8 == 3) != (y % 8 == 5);
    4: bright = (x + y) % 2 == 1;
    5: bright = (x % 16 < 8) != (y % 16 < 8);
    6: bright = (x % 8 == 3 && y % 8 == 3) != (x % 32 >= 16);
    default: bright = content.rng.below(2) == 1;
  endcase
  return bright ? top : 0;
endfunction

// Uni-directional HEVC prediction of one sample from a plane held here, edges padded
function int predict_sample(const ref int plane[], input int width, input int height,
                            input int bit_depth, input int x, input int y, input int mv_x,
                            input int mv_y);
  int fx = mv_x & 3;
  int fy = mv_y & 3;
  int ix = x + (mv_x >>> 2);
  int iy = y + (mv_y >>> 2);
  int shift = 14 - bit_depth;
  int sum = 0;
  for (int j = 0; j < 8; j++) begin
    int row = 0;
    int ry = clamp(iy + j - 3, 0, height - 1);
    if (luma_tap(fy, j) == 0) continue;
    for (int k = 0; k < 8; k++) begin
      row += luma_tap(fx, k) * plane[ry*width+clamp(ix+k-3, 0, width-1)];
    end
    sum += luma_tap(fy, j) * (row >>> (bit_depth - 8));
  end
  sum = sum >>> 6;
  return clamp((sum + (1 << (shift - 1))) >>> shift, 0, (1 << bit_depth) - 1);
endfunction

// Extreme content of a job: one pattern per CTU, and in every CTU each 16x16 block moved by
// the integer MV base plus its own quarter phase, so that the 16 blocks hold the 16 phases.
// A block's source is the prediction itself, the prediction with impulses at 0 and top, or its
// inverse, and which of these depends on the CTU, so every phase meets every kind.
function void fill_extremes(tme_job job, int unsigned variant, int base_x, int base_y,
                            ref int plane[]);
  int unsigned top = job.bit10 ? 1023 : 255;
  int bit_depth = job.bit10 ? 10 : 8;
  int w = job.width;
  int h = job.height;
  plane = new[w * h];
  for (int y = 0; y < h; y++) begin
    for (int x = 0; x < w; x++) begin
      int unsigned ctu = (x / 64) + job.ctu_cols() * (y / 64);
      plane[y*w+x] = extreme_sample((ctu + variant) % ExtremeKinds, x, y, top);
      put_sample(job.ref_base[0], job.ref_stride[0], job.bps(), x, y, plane[y*w+x]);
    end
  end

  for (int y = 0; y < h; y++) begin
    for (int x = 0; x < w; x++) begin
      int unsigned ctu = (x / 64) + job.ctu_cols() * (y / 64);
      int phase_x = (x / 16) % 4;
      int phase_y = (y / 16) % 4;
      int unsigned mode = (phase_x + 2 * phase_y + ctu + variant) % 4;
      int value = predict_sample(plane, w, h, bit_depth, x, y, 4 * base_x + phase_x,
                                 4 * base_y + phase_y);
      if (mode == 2 && content.rng.chance(12)) value = content.rng.below(2) ? top : 0;
      if (mode == 3) value = top - value;
      put_sample(job.src_base, job.src_stride, job.bps(), x, y, value);
    end
  end
  content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 22, 37);
endfunction

// L1 as L0 moved by a whole number of samples, so that both lanes find the same prediction and
// the bi-prediction adds two extreme intermediate samples
function void add_moved_reference(tme_job job, int shift_x, int shift_y);
  int dx[];
  int dy[];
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
                     job.bps(), job.width, job.height, dx, dy, 0);
endfunction

// The first pass at each fractional phase, the vertical pass alone, and the sum the second pass
// forms before its shift, over the whole plane, must reach the limits the taps allow
function void check_filter_limits(const ref int plane[], input int width, input int height,
                                  input int bit_depth);
  int unsigned top = (1 << bit_depth) - 1;
  int shift = bit_depth - 8;
  int first[4][];
  int first_max[4];
  int first_min[4];
  int reached = 0;
  for (int phase = 1; phase < 4; phase++) begin
    int seen_max = -(1 << 30);
    int seen_min = 1 << 30;
    int column_max = -(1 << 30);
    int column_min = 1 << 30;
    first_max[phase] = 0;
    first_min[phase] = 0;
    for (int k = 0; k < 8; k++) begin
      if (luma_tap(phase, k) > 0) first_max[phase] += luma_tap(phase, k) * int'(top);
      else first_min[phase] += luma_tap(phase, k) * int'(top);
    end
    first_max[phase] = first_max[phase] >>> shift;
    first_min[phase] = first_min[phase] >>> shift;
    first[phase] = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int row = 0;
        int column = 0;
        for (int k = 0; k < 8; k++) begin
          row += luma_tap(phase, k) * plane[y*width+clamp(x+k-3, 0, width-1)];
          column += luma_tap(phase, k) * plane[clamp(y+k-3, 0, height-1)*width+x];
        end
        row = row >>> shift;
        column = column >>> shift;
        first[phase][y*width+x] = row;
        if (row > seen_max) seen_max = row;
        if (row < seen_min) seen_min = row;
        if (column > column_max) column_max = column;
        if (column < column_min) column_min = column;
      end
    end
    if (seen_max != first_max[phase] || seen_min != first_min[phase] ||
        column_max != first_max[phase] || column_min != first_min[phase]) begin
      tb_fail($sformatf("phase %0d: the picture gives %0d to %0d across and %0d to %0d down, %s",
                        phase, seen_min, seen_max, column_min, column_max,
                        $sformatf("the taps %0d to %0d", first_min[phase], first_max[phase])));
    end else begin
      reached += 2;
    end
  end

  for (int phase_x = 1; phase_x < 4; phase_x++) begin
    for (int phase_y = 1; phase_y < 4; phase_y++) begin
      int want_max = 0;
      int want_min = 0;
      int seen_max = -(1 << 30);
      int seen_min = 1 << 30;
      for (int k = 0; k < 8; k++) begin
        int tap = luma_tap(phase_y, k);
        want_max += tap * (tap > 0 ? first_max[phase_x] : first_min[phase_x]);
        want_min += tap * (tap > 0 ? first_min[phase_x] : first_max[phase_x]);
      end
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          int sum = 0;
          for (int k = 0; k < 8; k++) begin
            sum += luma_tap(phase_y, k) * first[phase_x][clamp(y+k-3, 0, height-1)*width+x];
          end
          if (sum > seen_max) seen_max = sum;
          if (sum < seen_min) seen_min = sum;
        end
      end
      if (seen_max != want_max || seen_min != want_min) begin
        tb_fail($sformatf(
                "phase (%0d,%0d): the second pass sums %0d to %0d, the taps allow %0d to %0d",
                phase_x, phase_y, seen_min, seen_max, want_min, want_max));
      end else begin
        reached++;
      end
    end
  end
  $display("filter limits: %0d of 15 reached at %0d bits, half-sample first pass %0d to %0d",
           reached, bit_depth, first_min[2], first_max[2]);
endfunction

// Winning quarter phases of the refined entries of a job's records, per lane
function void count_phases(tme_job job, ref int unsigned wins[2][4][4]);
  foreach (job.records[r]) begin
    if (job.records[r].header.marked) continue;
    for (int unsigned lane = 0; lane < job.num_refs; lane++) begin
      for (int unsigned p = 0; p < TbCfg.PusPerLane; p++) begin
        entry_fields_t e = decode_entry(job.records[r].beats[3+lane*TbCfg.PusPerLane+p]);
        if (e.valid && e.refined) wins[lane][e.mv_x&3][e.mv_y&3]++;
      end
    end
  end
endfunction

// Refinement and bi-prediction over the extreme patterns with each metric and clip level, at
// 10 bits with both references in the large build. +no_bi leaves bi-prediction off, so that
// both lanes' refinement is checked apart from it.
task test_refine_extremes();
  int settings[4][2] = '{'{0, 0}, '{0, 1}, '{1, 0}, '{1, 255}};
  int unsigned wins[2][4][4];
  int unsigned lanes = TbCfg.Lanes;
  bit bi = TbCfg.Bi && !$test$plusargs("no_bi");
  tme_program search;
  write_lambda_table();
  search.push_back(step(SrcZero, 1, 4, 4, 0, 0, 0, 1));
  write_program(0, search);
  foreach (wins[l, i, j]) wins[l][i][j] = 0;

  foreach (settings[n]) begin
    int plane[];
    tme_job job = new_job(256, 128, 0, TbCfg.SampleBits == 10);
    job.refine = 1;
    job.metric = settings[n][0];
    job.clip = settings[n][1];
    job.amp = TbCfg.Amp && n % 2 == 1;
    fill_extremes(job, 3 * n, 1, -1, plane);
    if (lanes == 2) begin
      add_moved_reference(job, 2, -1);
      job.bi = bi;
    end
    $display("job %0d: the first CTU holds the %s", job.tag,
             extreme_kind_name(3 * n % ExtremeKinds));
    check_filter_limits(plane, job.width, job.height, job.bit10 ? 10 : 8);
    dram_plain(24 + 16 * n);
    run_job(job);
    count_phases(job, wins);
  end

  for (int unsigned lane = 0; lane < lanes; lane++) begin
    string line;
    int unsigned missing = 0;
    for (int fy = 0; fy < 4; fy++) begin
      for (int fx = 0; fx < 4; fx++) begin
        line = {line, $sformatf(" %0d", wins[lane][fx][fy])};
        if (wins[lane][fx][fy] == 0) missing++;
      end
      if (fy < 3) line = {line, " /"};
    end
    $display("lane %0d refined winners by quarter phase, rows of y phase:%s", lane, line);
    if (missing) tb_fail($sformatf("%0d quarter phases never win in lane %0d", missing, lane));
  end
endtask

// Read-bound jobs with a long latency and the data returned back to back, so that the 64
// bursts in flight are used up and every burst's last beat frees one: clean, with refinement
// (and bi-prediction in the large build), with errors on the last beat of bursts, and at 8 bits.
// A strip row of 64 samples is four beats, except at 8 bits in the large build where it is two,
// and the picture's last strip of 8 samples gives single-beat bursts that end on consecutive
// cycles.
task test_read_limit();
  tme_program quick;
  int unsigned bps = TbCfg.SampleBits == 10 ? 2 : 1;
  write_lambda_table();
  quick.push_back(step(SrcZero, 1, 1, 1, 0, 0, 0, 1));
  write_program(0, quick);

  for (int n = 0; n < 4; n++) begin
    tme_job job = new_job(328, 256, 0, n < 3 && bps == 2);
    longint idle_seen;
    longint busy_seen;
    logic [31:0] info;
    int unsigned at_limit = 0;
    job.refine = n == 1;
    fill_moving(job, 8, 2);
    if (TbCfg.Lanes == 2) begin
      add_second_reference(job);
      job.bi = n == 1;
    end

    // Strip rows near the bottom mark only the last two CTU rows, and the source row one CTU
    if (n == 2) begin
      int unsigned row_bytes = 64 * job.bps();
      dram.error_last_beat = 1;
      for (int lane = 0; lane < int'(job.num_refs); lane++) begin
        int unsigned lo = job.ref_base[lane] + (230 + 15 * lane) * job.ref_stride[lane] +
            (2 + 2 * lane) * row_bytes + row_bytes - BusBytes;
        add_read_error(lo, lo + BusBytes, lane ? AxiRespDecerr : AxiRespSlverr);
      end
      begin
        int unsigned lo = job.src_base + 40 * job.src_stride + 3 * row_bytes + row_bytes - BusBytes;
        add_read_error(lo, lo + BusBytes);
      end
    end
    dram_plain(n == 3 ? 140 : 200);
    dram.clear_statistics();
    dram.error_log.delete();

    push_timed(job, idle_seen, busy_seen);
    check_cycles(job, idle_seen, busy_seen);
    finish_job(job);
    check_budget_info(job, "after a job at the read limit");
    check_error_capture(job, "after a job at the read limit");
    if (n == 2) begin
      check_marked_count(job);
    end else begin
      apb_read(RegDoneInfo, info);
      if (info != {16'(tme_model_marked_count()), 16'(job.tag)}) begin
        tb_fail($sformatf("DONE_INFO 0x%08h, the model gives %0d marked CTUs for job %0d", info,
                          tme_model_marked_count(), job.tag));
      end
    end

    foreach (dram.error_log[i]) begin
      if (dram.error_log[i].outstanding == TbCfg.RdOutstanding) at_limit++;
    end
    $display("job %0d: read limit %0d reached %0d times, %0d of %0d cycles at it", job.tag,
             TbCfg.RdOutstanding, dram.limit_refills, dram.limit_cycles,
             bench.cycle - job.push_cycle);
    if (dram.error_log.size() > 0) begin
      $display("job %0d: %0d of %0d read error responses taken at the limit", job.tag, at_limit,
               dram.error_log.size());
    end
    if (dram.outstanding_peak != TbCfg.RdOutstanding) begin
      tb_fail($sformatf("at most %0d read bursts were outstanding, the block may have %0d",
                        dram.outstanding_peak, TbCfg.RdOutstanding));
    end
    if (dram.limit_refills < 100) begin
      tb_fail($sformatf("the read limit was reached only %0d times", dram.limit_refills));
    end
    if (n == 2) begin
      if (dram.error_log.size() == 0) tb_fail("no read error response was taken");
      if (at_limit == 0) tb_fail("no read error response was taken at the read limit");
      dram.error_last_beat = 0;
      dram.error_ranges.delete();
      tme_model_error_clear();
    end
  end
endtask
