// Unit testbench of tme_bi: two lane drivers, a result reader in place of tme_out, and expected
// values from the specification's formulas
module tb_bi;
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = TmeCfgLarge;
  localparam int Slots = Cfg.FmeRate / 64;
  localparam int Beats = BiBlocks / Slots;
  localparam int MaxCtus = 6;

  typedef struct {
    int sad;
    int satd;
    int cost;
  } expect_t;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  job_t job;
  logic job_start;
  logic abort;
  logic [1:0] valid;
  logic [1:0] ready;
  bi_block_t [1:0][Slots-1:0] block;
  logic [1:0][LambdaBits-1:0] lambda;
  logic [BiEntryBits-1:0] res_addr;
  bi_result_t res;
  logic res_release;
  logic done_valid;
  logic done_ready;
  logic idle;

  always #5 clk = ~clk;

  tme_bi #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .abort_i      (abort),
      .valid_i      (valid),
      .ready_o      (ready),
      .block_i      (block),
      .lambda_i     (lambda),
      .res_addr_i   (res_addr),
      .res_o        (res),
      .res_release_i(res_release),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .idle_o       (idle)
  );

  // Test state
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int block_entry[BiBlocks];
  bit block_first[BiBlocks];
  bit block_last[BiBlocks];

  // Job under test and its stimulus
  int bit_depth;
  int ctus;
  int pred[MaxCtus][2][BiBlocks][64];
  int src[MaxCtus][BiBlocks][64];
  int mv_x[MaxCtus][2][BiEntries];
  int mv_y[MaxCtus][2][BiEntries];
  int mvd_bits[MaxCtus][2][BiEntries];
  int ctu_lambda[MaxCtus];
  expect_t expected[MaxCtus][BiEntries];

  // Pacing
  int gap_pct[2];
  int gap_max[2];
  int done_delay_max;
  int release_delay_max;
  int read_gap_pct;

  // Progress
  int beats_taken[2];
  int tokens_taken;
  int released;
  int reads_after_stop;
  int entries_read;
  bit stop;
  bit hold_reader;
  bit reading;

  always @(posedge clk) cycle <= cycle + 1;

  // CTU watchdog. While a job is open, every done token and every release must come within
  // ctu_limit cycles of the previous one, of the job start or of the abort. A fault that loses a
  // CTU then stops the test at once instead of at the global timeout.
  bit job_open;
  int ctu_limit;
  longint ctu_quiet;
  longint ctu_quiet_max;

  // Cycles in which both lanes offer and the unit waits for a free buffer
  int stalls = 0;
  always @(posedge clk) begin
    if (rst_n && valid == 2'b11 && ready == '0 && dut.active_q) stalls <= stalls + 1;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("tb_bi: %s", what);
    end
  endfunction

  // Entry of every block: D's 64 blocks, then per quarter its 32x32, four 16x16 and sixteen 8x8
  function automatic void build_entries();
    int b;
    int e;
    b = 0;
    e = 0;
    for (int k = 0; k < 64; k++) begin
      block_entry[b] = 0;
      block_first[b] = k == 0;
      block_last[b]  = k == 63;
      b++;
    end
    e = 1;
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < 16; k++) begin
        block_entry[b] = e;
        block_first[b] = k == 0;
        block_last[b]  = k == 15;
        b++;
      end
      e++;
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < 4; k++) begin
          block_entry[b] = e;
          block_first[b] = k == 0;
          block_last[b]  = k == 3;
          b++;
        end
        e++;
      end
      for (int c = 0; c < 16; c++) begin
        block_entry[b] = e;
        block_first[b] = 1'b1;
        block_last[b]  = 1'b1;
        b++;
        e++;
      end
    end
    check(b == BiBlocks && e == BiEntries, "entry table size");
  endfunction

  // Sum of the magnitudes of the 8x8 Hadamard transform, as two matrix products
  function automatic int hadamard_sum(input int r[64]);
    int rows  [64];
    int total;
    for (int y = 0; y < 8; y++) begin
      for (int v = 0; v < 8; v++) begin
        rows[8*y+v] = 0;
        for (int x = 0; x < 8; x++) begin
          rows[8*y+v] += ($countones(v & x) % 2) ? -r[8*y+x] : r[8*y+x];
        end
      end
    end
    total = 0;
    for (int u = 0; u < 8; u++) begin
      for (int v = 0; v < 8; v++) begin
        int c;
        c = 0;
        for (int y = 0; y < 8; y++) c += ($countones(u & y) % 2) ? -rows[8*y+v] : rows[8*y+v];
        total += (c < 0) ? -c : c;
      end
    end
    return total;
  endfunction

  // Bi-prediction entries of CTU n from the specification
  function automatic void compute_expected(int n);
    int max_sample;
    int limit;
    longint sad[BiEntries];
    longint satd[BiEntries];
    max_sample = (1 << bit_depth) - 1;
    limit = int'(job.satd_clip) << (bit_depth - 8);
    for (int e = 0; e < BiEntries; e++) begin
      sad[e]  = 0;
      satd[e] = 0;
    end
    for (int b = 0; b < BiBlocks; b++) begin
      int r[64];
      for (int k = 0; k < 64; k++) begin
        int p;
        int d;
        p = (pred[n][0][b][k] + pred[n][1][b][k] + (1 << (14 - bit_depth))) >>> (15 - bit_depth);
        if (p < 0) p = 0;
        if (p > max_sample) p = max_sample;
        d = src[n][b][k] - p;
        sad[block_entry[b]] += (d < 0) ? -d : d;
        if (limit != 0 && d > limit) d = limit;
        if (limit != 0 && d < -limit) d = -limit;
        r[k] = d;
      end
      satd[block_entry[b]] += (hadamard_sum(r) + 2) >> 2;
    end
    for (int e = 0; e < BiEntries; e++) begin
      longint metric;
      longint rate;
      expected[n][e].sad = int'(sad[e] >> (bit_depth - 8));
      expected[n][e].satd = int'(satd[e] >> (bit_depth - 8));
      metric = job.metric_sad ? expected[n][e].sad : expected[n][e].satd;
      rate = (longint'(ctu_lambda[n]) * (mvd_bits[n][0][e] + mvd_bits[n][1][e]) + 8) >> 4;
      expected[n][e].cost = int'(metric + rate);
    end
  endfunction

  // Stimulus of one CTU. Near blocks predict the source closely, wild ones take any
  // intermediate value, and peak blocks put the largest residual on one Hadamard basis pattern.
  function automatic void make_ctu(int n);
    int max_sample;
    int up;
    max_sample = (1 << bit_depth) - 1;
    up = 14 - bit_depth;
    ctu_lambda[n] = ($urandom_range(1, 4) == 1) ? 16'hFFFF : $urandom_range(0, 4000);
    for (int e = 0; e < BiEntries; e++) begin
      for (int l = 0; l < 2; l++) begin
        mv_x[n][l][e] = $urandom_range(0, 4095) - 2048;
        mv_y[n][l][e] = $urandom_range(0, 4095) - 2048;
        mvd_bits[n][l][e] = ($urandom_range(1, 8) == 1) ? 127 : $urandom_range(2, 30);
      end
    end
    for (int b = 0; b < BiBlocks; b++) begin
      int kind;
      int pattern;
      kind = $urandom_range(0, 9);
      pattern = $urandom_range(0, 63);
      for (int k = 0; k < 64; k++) begin
        int s;
        if (kind < 5) begin
          s = $urandom_range(0, max_sample);
          for (int l = 0; l < 2; l++) begin
            pred[n][l][b][k] = (s << up) + $urandom_range(0, 8 << up) - (4 << up);
          end
        end else if (kind < 8) begin
          s = $urandom_range(0, max_sample);
          for (int l = 0; l < 2; l++) pred[n][l][b][k] = $urandom_range(0, 32767) - 8192;
        end else begin
          bit high;
          high = ($countones((pattern >> 3) & (k >> 3)) + $countones((pattern & 7) & (k & 7))) % 2;
          s = high ? max_sample : 0;
          for (int l = 0; l < 2; l++) pred[n][l][b][k] = high ? -4096 : (max_sample + 40) << up;
        end
        src[n][b][k] = s;
      end
    end
    compute_expected(n);
  endfunction

  // Four times the mean cycles of one CTU: the slower lane's beats with its gaps, and the
  // reader's wait for the token, its reads with their gaps and its wait before the release. The
  // unit's own pipeline adds a few tens of cycles, far inside the margin.
  function automatic int ctu_budget();
    int lane;
    int reader;
    lane = 0;
    for (int l = 0; l < 2; l++) begin
      int mean;
      mean = Beats * (200 + gap_pct[l] * (1 + gap_max[l])) / 200;
      if (mean > lane) lane = mean;
    end
    reader = done_delay_max + BiEntries * 100 / (100 - read_gap_pct) + release_delay_max;
    return 4 * (lane + reader);
  endfunction

  task automatic new_job(input bit bi_on);
    bit_depth = $urandom_range(0, 1) ? 10 : 8;
    job = '0;
    job.tag = 16'($urandom());
    job.bit10 = bit_depth == 10;
    job.num_refs = 2'd2;
    job.bi = bi_on;
    job.refine = $urandom_range(0, 1);
    job.metric_sad = $urandom_range(0, 1);
    job.satd_clip = $urandom_range(0, 1) ? 8'd0 : 8'($urandom_range(1, 255));
    if ($urandom_range(0, 3) == 0) job.satd_clip = 8'($urandom_range(1, 12));
    for (int n = 0; n < ctus; n++) make_ctu(n);
    beats_taken = '{0, 0};
    tokens_taken = 0;
    released = 0;
    reads_after_stop = 0;
    stop = 0;
    hold_reader = 0;
    reading = 0;
    ctu_limit = ctu_budget();
    ctu_quiet_max = 0;
    job_open = 1;
    @(negedge clk);
    job_start = 1'b1;
    valid = '0;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  function automatic bi_block_t block_of(int n, int l, int b);
    bi_block_t blk;
    int e;
    e = block_entry[b];
    blk = '0;
    blk.valid = 1'b1;
    blk.entry = BiEntryBits'(e);
    blk.first = block_first[b];
    blk.last = block_last[b];
    blk.mv.x = QmvBits'(mv_x[n][l][e]);
    blk.mv.y = QmvBits'(mv_y[n][l][e]);
    blk.mvd_bits = MvdBitsWidth'(mvd_bits[n][l][e]);
    for (int k = 0; k < 64; k++) begin
      blk.pred[k] = PredBits'(pred[n][l][b][k]);
      blk.src[k]  = MaxSampleBits'(src[n][b][k]);
    end
    return blk;
  endfunction

  // One lane's stream, beats held until taken, gaps at the lane's own rate
  task automatic drive_lane(input int l);
    for (int n = 0; n < ctus && !stop; n++) begin
      for (int beat = 0; beat < Beats && !stop; beat++) begin
        if ($urandom_range(1, 100) <= gap_pct[l])
          repeat ($urandom_range(1, gap_max[l])) @(negedge clk);
        if (stop) break;
        for (int s = 0; s < Slots; s++) block[l][s] = block_of(n, l, Slots * beat + s);
        lambda[l] = LambdaBits'(ctu_lambda[n]);
        valid[l]  = 1'b1;
        do @(posedge clk); while (!ready[l] && !stop);
        if (!stop) beats_taken[l]++;
        @(negedge clk);
        valid[l]  = 1'b0;
        block[l]  = 'x;
        lambda[l] = 'x;
      end
    end
    valid[l] = 1'b0;
  endtask

  // tme_out's side: take the token, read every entry in a random order, release later. A CTU
  // whose token was taken before an abort is read to its end, as tme_out finishes a record it
  // has begun, but it is not released.
  task automatic read_results();
    for (int n = 0; n < ctus && !stop; n++) begin
      int order[BiEntries];
      @(negedge clk);
      while (!done_valid && !stop) @(negedge clk);
      if (stop) break;
      repeat ($urandom_range(0, done_delay_max)) @(negedge clk);
      while (hold_reader && !stop) @(negedge clk);
      if (stop) break;
      done_ready = 1'b1;
      reading = 1;
      entries_read = 0;
      @(posedge clk);
      check(done_valid, "done token withdrawn");
      check(beats_taken[0] >= Beats * (n + 1) && beats_taken[1] >= Beats * (n + 1), $sformatf(
            "CTU %0d done before its last beat", n));
      tokens_taken++;
      @(negedge clk);
      done_ready = 1'b0;
      foreach (order[e]) order[e] = e;
      order.shuffle();
      res_addr = BiEntryBits'(order[0]);
      for (int i = 0; i < BiEntries; i++) begin
        int e;
        e = order[i];
        while ($urandom_range(1, 100) <= read_gap_pct) @(negedge clk);
        @(negedge clk);
        entries_read = i + 1;
        if (stop) reads_after_stop++;
        check(
            res.valid && res.sad == BiSadBits'(expected[n][e].sad) &&
                  res.satd == BiSatdBits'(expected[n][e].satd) &&
                  res.cost == BiCostBits'(expected[n][e].cost) &&
                  res.mv_l0.x == QmvBits'(mv_x[n][0][e]) && res.mv_l0.y == QmvBits'(mv_y[n][0][e]) &&
                  res.mv_l1.x == QmvBits'(mv_x[n][1][e]) && res.mv_l1.y == QmvBits'(mv_y[n][1][e]),
            $sformatf(
            "CTU %0d entry %0d: SAD %0d SATD %0d cost %0d, expected %0d %0d %0d",
            n,
            e,
            res.sad,
            res.satd,
            res.cost,
            expected[n][e].sad,
            expected[n][e].satd,
            expected[n][e].cost
            ));
        if (i + 1 < BiEntries) res_addr = BiEntryBits'(order[i+1]);
      end
      if (stop) begin
        reading = 0;
        break;
      end
      repeat ($urandom_range(0, release_delay_max)) @(negedge clk);
      if (!stop) begin
        res_release = 1'b1;
        @(negedge clk);
        res_release = 1'b0;
        released++;
      end
      reading = 0;
    end
  endtask

  task automatic run_job(input int count);
    ctus = count;
    new_job(1'b1);
    fork
      drive_lane(0);
      drive_lane(1);
      read_results();
      begin
        repeat (200000) @(negedge clk);
        check(0, "job timed out");
        stop = 1;
      end
    join_any
    wait (released == ctus || stop);
    disable fork;
    valid = '0;
    done_ready = 1'b0;
    res_release = 1'b0;
    repeat (3) @(negedge clk);
    check(tokens_taken == ctus && released == ctus, $sformatf(
          "%0d tokens and %0d releases of %0d CTUs", tokens_taken, released, ctus));
    check(idle && !done_valid, "not idle after the job");
    job_open = 0;
    $display("tb_bi: %0d CTUs at %0d bits, metric %s, clip %0d, done at %0d, longest CTU %0d of %0d cycles",
             ctus, bit_depth, job.metric_sad ? "SAD" : "SATD", job.satd_clip, cycle, ctu_quiet_max,
             ctu_limit);
  endtask

  // Abort, or start the next job, at a random point of the streams, then check that nothing is
  // left and that a beat still offered after an abort is not taken before the next job starts
  // The interrupt points live outside the task, because a forked process that waits on a local
  // of its task loses the variable in some simulators
  int target;
  int read_target;

  task automatic run_aborted_job(input bit restart, input bit mid_read);
    ctus = 3;
    new_job(1'b1);
    target = $urandom_range(1, 3 * Beats - 1);
    read_target = $urandom_range(1, BiEntries - 1);
    fork
      drive_lane(0);
      drive_lane(1);
      read_results();
      begin
        if (mid_read) begin
          wait (reading && entries_read >= read_target);
        end else begin
          wait (beats_taken[0] >= target);
          repeat ($urandom_range(0, 20)) @(negedge clk);
        end
        if (restart) begin
          hold_reader = 1;
          @(negedge clk);
          while (reading) @(negedge clk);
        end
        if (restart) begin
          job_start = 1'b1;
          valid = '0;
        end else begin
          abort = 1'b1;
        end
        stop = 1;
        @(negedge clk);
        abort = 1'b0;
        job_start = 1'b0;
      end
    join_any
    wait (stop);
    @(negedge clk);
    wait (!reading);
    @(negedge clk);
    disable fork;
    abort = 1'b0;
    job_start = 1'b0;
    valid = '0;
    done_ready = 1'b0;
    res_release = 1'b0;
    @(negedge clk);
    check(idle && !done_valid && ready == '0, "not flushed by the abort or job start");
    job_open = 0;
    if (!restart) begin
      valid = 2'b11;
      for (int l = 0; l < 2; l++) for (int s = 0; s < Slots; s++) block[l][s] = block_of(0, l, s);
      repeat (4) begin
        @(posedge clk);
        check(ready == '0, "beat taken after the abort");
      end
    end
    $display("tb_bi: %s after %0d and %0d beats, %0d tokens, %0d entries read after it",
             restart ? "restarted" : "aborted", beats_taken[0], beats_taken[1], tokens_taken,
             reads_after_stop);
  endtask

  // A job without bi-prediction never takes a beat; the abort lets the lanes withdraw the offer
  task automatic run_uni_job();
    ctus = 1;
    new_job(1'b0);
    job_open = 0;
    valid = 2'b11;
    for (int l = 0; l < 2; l++) for (int s = 0; s < Slots; s++) block[l][s] = block_of(0, l, s);
    repeat (20) begin
      @(posedge clk);
      check(ready == '0 && !done_valid, "beat taken in a job without bi-prediction");
    end
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    valid = '0;
  endtask

  task automatic pace(input bit lanes_eager, input bit reader_eager);
    for (int l = 0; l < 2; l++) begin
      gap_pct[l] = lanes_eager ? 0 : $urandom_range(0, 60);
      gap_max[l] = $urandom_range(1, 40);
    end
    done_delay_max = reader_eager ? 0 : $urandom_range(0, 300);
    release_delay_max = reader_eager ? 0 : $urandom_range(0, 300);
    read_gap_pct = reader_eager ? 0 : $urandom_range(0, 50);
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    job = '0;
    job_open = 0;
    job_start = 1'b0;
    abort = 1'b0;
    valid = '0;
    block = '0;
    lambda = '0;
    res_addr = '0;
    res_release = 1'b0;
    done_ready = 1'b0;
    build_entries();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(ready == '0 && !done_valid, "port active in reset");
    rst_n = 1'b1;

    case (scenario)
      "normal": begin
        pace(1'b1, 1'b1);
        run_job(4);
        pace(1'b1, 1'b0);
        run_job(MaxCtus);
        for (int n = 0; n < 5; n++) begin
          pace(1'b0, 1'b0);
          run_job($urandom_range(1, MaxCtus));
        end
        run_uni_job();
        pace(1'b0, 1'b0);
        run_job(2);
      end
      "abort": begin
        for (int n = 0; n < 6; n++) begin
          pace(n < 2, n == 0);
          run_aborted_job(n >= 4, n % 2 == 1 && n < 4);
          pace(1'b0, 1'b0);
          run_job(2);
        end
      end
      default: check(0, $sformatf("unknown scenario %s", scenario));
    endcase

    $display("tb_bi %s: %0d checks, %0d errors, %0d cycles, %0d stalled on the result buffers",
             scenario, checks, errors, cycle, stalls);
    if (errors != 0) $error("tb_bi: FAILED");
    $finish;
  end

  initial begin
    #200ms;
    $error("tb_bi: timeout");
    $finish;
  end

  // Keep the watchdog below every other process. Each process draws its random seed in source
  // order, so a process placed earlier would change the stimulus of every seed in the list.
  always @(posedge clk) begin
    if (!rst_n || !job_open || job_start || abort || (done_valid && done_ready) || res_release)
    begin
      ctu_quiet <= 0;
    end else begin
      ctu_quiet <= ctu_quiet + 1;
      if (ctu_quiet + 1 > ctu_quiet_max) ctu_quiet_max <= ctu_quiet + 1;
      if (ctu_quiet + 1 > ctu_limit) begin
        $error("tb_bi: no done token or release for %0d cycles, %0d tokens and %0d releases of %0d CTUs",
               ctu_limit, tokens_taken, released, ctus);
        $finish;
      end
    end
  end

endmodule
