// Sequencer unit bench: random programs checked command by command against the model
module tb_seq #(
    parameter tme_pkg::tme_cfg_t Cfg = tme_pkg::TmeCfgSmall
);

  import tme_pkg::*;
  import tb_seq_model_pkg::*;

  localparam int unsigned NumJobs = 6;
  localparam int unsigned TimeoutCycles = 2_000_000;

  typedef struct {
    ctu_token_t token;
    int         transposes[$];
    visit_t     visits[$];
    int         cycles;
    bit         stopped;
  } expect_t;

  typedef struct {
    int        due;
    cand_tag_t tag;
  } track_t;

  logic                        clk;
  logic                        rst_n = 1'b1;
  job_t                        job;
  logic                        job_start;
  logic                        abort;
  program_t                    microcode;
  logic                        fetch_valid;
  logic                        fetch_ready;
  fetch_info_t                 fetch;
  logic                        start_valid;
  unit_start_t  [NumUnits-1:0] start;
  logic                        start_ready;
  imv_t         [NumUnits-1:0] prior;
  logic                        track_valid;
  unit_e                       track_unit;
  logic                        cmd_valid;
  logic                        cmd_ready;
  arr_cmd_t                    cmd;
  logic                        end_valid;
  logic                        end_ready;
  logic                        done_valid;
  logic                        done_ready;
  ctu_token_t                  done_token;
  search_info_t                done;

  tme_seq #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .abort_i      (abort),
      .program_i    (microcode),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_i      (fetch),
      .start_valid_o(start_valid),
      .start_i      (start),
      .start_ready_i(start_ready),
      .prior_i      (prior),
      .track_valid_i(track_valid),
      .track_unit_i (track_unit),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready),
      .cmd_o        (cmd),
      .end_valid_o  (end_valid),
      .end_ready_i  (end_ready),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_token_o (done_token),
      .done_o       (done)
  );

  // The clock starts once the reset has been asserted
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

  // Bench state
  int          cycle;
  int          errors;
  int          ctus_checked;
  int          visits_checked;
  int          stops_seen;
  int          drains_seen;
  int          salt;
  int          ready_percent;
  bit          hv_timing;
  bit          aborting;
  predictors_t pred;
  expect_t     expected       [       $];
  track_t      tracks         [       $];
  longint      best_score     [NumUnits];
  int          eval_count;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("tb_seq: %s", message);
  endtask

  function automatic int pick(int low, int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  // Random legal microcode
  function automatic program_t random_program(bit wide);
    program_t result;
    int steps;
    steps = pick(1, StepsPerProgram);
    for (int s = 0; s < StepsPerProgram; s++) begin
      step_t word;
      int    half_w;
      int    half_h;
      word = step_t'({$urandom, $urandom});
      if (s < steps) begin
        word.src  = 3'(s == 0 ? pick(0, 3) : pick(0, 4));
        word.last = s == steps - 1;
        word.rate = 2'(pick(1, 2));
        if (pick(0, 3) == 0) begin
          word.off_x = 8'(pick(-128, 127));
          word.off_y = 8'(pick(-128, 127));
        end else begin
          word.off_x = 8'(pick(-3, 3));
          word.off_y = 8'(pick(-3, 3));
        end
        if (wide) begin
          half_w = pick(0, Cfg.RangeX);
          half_h = pick(0, Cfg.RangeY);
        end else begin
          half_w = pick(0, 10);
          half_h = pick(0, 8);
        end
        word.half_w = 8'(half_w);
        word.half_h = 8'(half_h);
        word.corner = 8'(pick(0, half_w < half_h ? half_w : half_h));
      end
      result[s] = word;
    end
    return result;
  endfunction

  function automatic point_t random_predictor();
    if (pick(0, 2) == 0) return '{pick(-8, 8), pick(-8, 8)};
    return '{pick(-512, 512), pick(-512, 512)};
  endfunction

  // Job start and tokens in raster order
  task automatic run_job(int index);
    int cols;
    int rows;
    bit wide;
    wide = pick(0, 4) == 0;
    cols = pick(1, 6);
    rows = pick(1, 3);
    run_tile(index, wide, cols, 0, cols, rows, 1'b0);
  endtask

  // Tokens of the tile of cols CTU columns from column first in tile scan, with picture
  // positions. A short job keeps the budget below 1500 cycles.
  task automatic run_tile(int index, bit wide, int picture_cols, int first, int cols, int rows,
                          bit short_budget);
    int abort_at;
    job = '0;
    job.tag = 16'(index);
    job.range_x = 8'(pick(0, 3) == 0 ? Cfg.RangeX : pick(1, Cfg.RangeX));
    job.range_y = 8'(pick(0, 3) == 0 ? Cfg.RangeY : pick(1, Cfg.RangeY));
    job.ctu_cols = CtuColCountBits'(picture_cols);
    job.ctu_rows = CtuRowCountBits'(rows);
    job.tile_first_col = CtuColBits'(first);
    job.tile_col_count = (first + cols == picture_cols) ? 8'd0 : 8'(cols);
    job.tile_cols = CtuColCountBits'(cols);
    job.tile_last_col = CtuColBits'(first + cols - 1);
    job.tile_ctus = CtuCountBits'(cols * rows);
    case (pick(
        0, 4
    ))
      0: job.budget = 20'(pick(1, 60));
      1: job.budget = 20'(pick(60, 1500));
      2: job.budget = wide ? 20'(pick(100, 6000)) : 20'(pick(1500, 20000));
      default: job.budget = wide ? 20'(pick(100, 6000)) : 20'hFFFFF;
    endcase
    if (short_budget && job.budget > 20'd1500) job.budget = 20'(pick(60, 1500));
    microcode = random_program(wide);
    salt = int'($urandom);
    ready_percent = pick(0, 2) == 0 ? 100 : pick(30, 95);
    hv_timing = pick(0, 1) == 1;
    abort_at = (index % 3 == 2) ? pick(0, cols * rows - 1) : -1;
    $display(
        "tb_seq: job %0d, %0dx%0d CTUs from column %0d of %0d, range %0dx%0d, budget %0d, abort at %0d",
        index, cols, rows, first, picture_cols, job.range_x, job.range_y, job.budget, abort_at);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    for (int cy = 0; cy < rows; cy++) begin
      for (int cx = 0; cx < cols; cx++) begin
        fetch = '0;
        fetch.token.ctu_x = CtuColBits'(first + cx);
        fetch.token.ctu_y = CtuRowBits'(cy);
        fetch.token.last_col = cx == cols - 1;
        fetch.token.last_row = cy == rows - 1;
        fetch_valid = 1'b1;
        if (cy * cols + cx == abort_at) begin
          repeat (pick(1, 400)) @(negedge clk);
          abort_now();
          return;
        end
        do @(posedge clk); while (!fetch_ready);
        @(negedge clk);
        fetch_valid = 1'b0;
        repeat (pick(0, 3)) @(negedge clk);
      end
    end
    while (expected.size() != 0 || done_valid) @(posedge clk);
  endtask

  // Abort in mid-CTU: the lane must go quiet and drop its token
  task automatic abort_now();
    abort = 1'b1;
    aborting = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    tracks.delete();
    expected.delete();
    repeat (20) begin
      @(posedge clk);
      if (cmd_valid || start_valid || done_valid || end_valid) fail("activity after abort");
      if (fetch_valid && fetch_ready) begin
        @(negedge clk);
        fetch_valid = 1'b0;
      end
    end
    if (fetch_valid) fail("token not dropped after abort");
    aborting = 1'b0;
  endtask

  // Predictors: handed over after a random delay, with the CTU's expected commands
  always @(posedge clk) begin
    start_ready <= 1'b0;
    if (start_valid && !start_ready && !aborting && pick(0, 2) == 0) begin
      expect_t entry;
      for (int u = 0; u < NumUnits; u++) begin
        pred.spatial[u] = random_predictor();
        pred.temporal[u] = random_predictor();
        pred.mvp[u] = random_predictor();
        start[u].spatial <= '{x: ImvBits'(pred.spatial[u].x), y: ImvBits'(pred.spatial[u].y)};
        start[u].temporal <= '{x: ImvBits'(pred.temporal[u].x), y: ImvBits'(pred.temporal[u].y)};
        start[u].mvp <= '{x: ImvBits'(pred.mvp[u].x), y: ImvBits'(pred.mvp[u].y)};
        best_score[u] = -1;
        prior[u] <= 'x;
      end
      entry.token = fetch.token;
      entry.transposes.delete();
      entry.transposes.push_back(int'(fetch.token.ctu_x));
      run_ctu(microcode, int'(job.range_x), int'(job.range_y), int'(job.budget), Cfg.SadPasses,
              pred, salt, entry.visits, entry.cycles, entry.stopped);
      expected.push_back(entry);
      start_ready <= 1'b1;
    end
  end

  // Array sink with random stalls, or with the array's own occupancy
  int busy_cycles;
  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      if (hv_timing && cmd.op == ArrReload) busy_cycles <= 32 + Cfg.SadPasses - 1;
      else if (hv_timing && cmd.eval) busy_cycles <= Cfg.SadPasses - 1;
      else if (hv_timing && cmd.op == ArrTranspose) busy_cycles <= 30;
    end else if (busy_cycles > 0) begin
      busy_cycles <= busy_cycles - 1;
    end
    cmd_ready <= (busy_cycles <= 1 || !hv_timing) && int'($urandom % 100) < ready_percent;
  end

  // Tracking: each evaluated candidate comes back in order after the pipeline latency
  always @(posedge clk) begin
    track_valid <= 1'b0;
    if (cmd_valid && cmd_ready && cmd.eval && !aborting) begin
      int due;
      due = cycle + pick(6, 40);
      if (tracks.size() > 0 && tracks[$].due >= due) due = tracks[$].due + 1;
      tracks.push_back('{due, cmd.tag});
    end
    if (!aborting && tracks.size() > 0 && tracks[0].due <= cycle) begin
      track_t item;
      longint value;
      item  = tracks.pop_front();
      value = score(int'(item.tag.unit), int'(item.tag.mv.x), int'(item.tag.mv.y), salt);
      if (best_score[item.tag.unit] < 0 || value < best_score[item.tag.unit]) begin
        best_score[item.tag.unit] = value;
        prior[item.tag.unit] <= item.tag.mv;
      end
      track_valid <= 1'b1;
      track_unit  <= item.tag.unit;
    end
  end

  // End of search: every candidate must have been tracked
  always @(posedge clk) begin
    end_ready <= 1'b0;
    if (end_valid && !end_ready && pick(0, 3) == 0) begin
      if (tracks.size() != 0 || track_valid)
        fail("search ended before its last candidate was tracked");
      end_ready <= 1'b1;
    end
  end

  // Command stream against the model
  int transpose_index;
  int visit_index;
  int move_shifts;
  int array_x;
  int array_y;
  bit released;

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready && !aborting) begin
      if (expected.size() == 0) begin
        fail("command with no CTU started");
      end else begin
        expect_t exp;
        exp = expected[0];
        if (released) fail("command after the release");
        if (cmd.op != ArrTranspose && (cmd.ctu_x != exp.token.ctu_x ||
                                       cmd.ctu_y != exp.token.ctu_y)) begin
          fail("command for the wrong CTU");
        end
        case (cmd.op)
          ArrTranspose: begin
            if (visit_index != 0 || move_shifts != 0) fail("transpose inside the search");
            if (transpose_index >= exp.transposes.size()) fail("extra transpose");
            else if (int'(cmd.ctu_x) != exp.transposes[transpose_index] || cmd.ctu_y != exp.token.ctu_y)
              fail($sformatf(
                   "transpose for column %0d, expected %0d",
                   cmd.ctu_x,
                   exp.transposes[transpose_index]
                   ));
            transpose_index++;
          end
          ArrReload, ArrShift: begin
            if (transpose_index != exp.transposes.size()) fail("search before every transpose");
            if (cmd.op == ArrReload) begin
              if (move_shifts != 0) fail("reload inside a move");
              array_x = int'(cmd.tag.mv.x);
              array_y = int'(cmd.tag.mv.y);
              if (!cmd.eval) fail("reload without evaluation");
            end else begin
              int distance;
              // D moves in decimated samples, two MV units each
              distance = (cmd.two ? 2 : 1) * (cmd.tag.unit == UnitD ? 2 : 1);
              case (cmd.dir)
                DirDown:  array_y += distance;
                DirLeft:  array_x -= distance;
                DirRight: array_x += distance;
                default:  fail("bad shift direction");
              endcase
            end
            move_shifts++;
            if (cmd.eval) begin
              if (visit_index >= exp.visits.size()) begin
                fail($sformatf(
                     "extra candidate (%0d,%0d) of unit %0d",
                     cmd.tag.mv.x,
                     cmd.tag.mv.y,
                     cmd.tag.unit
                     ));
              end else begin
                visit_t visit;
                visit = exp.visits[visit_index];
                if (array_x != int'(cmd.tag.mv.x) || array_y != int'(cmd.tag.mv.y))
                  fail($sformatf(
                       "tag (%0d,%0d) but array at (%0d,%0d)",
                       cmd.tag.mv.x,
                       cmd.tag.mv.y,
                       array_x,
                       array_y
                       ));
                if (visit.x != array_x || visit.y != array_y || visit.unit != int'(cmd.tag.unit) ||
                    visit.step != int'(cmd.tag.step) || visit.drain != cmd.tag.drain)
                  fail($sformatf(
                       "candidate %0d: unit %0d step %0d drain %0d at (%0d,%0d), expected unit %0d step %0d drain %0d at (%0d,%0d)",
                       visit_index,
                       cmd.tag.unit,
                       cmd.tag.step,
                       cmd.tag.drain,
                       array_x,
                       array_y,
                       visit.unit,
                       visit.step,
                       visit.drain,
                       visit.x,
                       visit.y
                       ));
                if (visit.first != (cmd.op == ArrReload))
                  fail($sformatf(
                       "candidate %0d: reload %0d, expected %0d",
                       visit_index,
                       cmd.op == ArrReload,
                       visit.first
                       ));
                if (!visit.first && move_shifts != visit.shifts)
                  fail($sformatf(
                       "candidate %0d: %0d shifts, expected %0d",
                       visit_index,
                       move_shifts,
                       visit.shifts
                       ));
                if (visit.drain) drains_seen++;
              end
              visit_index++;
              move_shifts = 0;
            end
          end
          ArrRelease: begin
            if (visit_index != exp.visits.size())
              fail($sformatf("release after %0d of %0d candidates", visit_index, exp.visits.size()
                   ));
            released = 1'b1;
          end
          default: fail("unknown command");
        endcase
      end
    end
  end

  // Result of each CTU
  always @(posedge clk) begin
    done_ready <= int'($urandom % 100) < 60;
    if (done_valid && done_ready && !aborting) begin
      if (expected.size() == 0) begin
        fail("done with no CTU started");
      end else begin
        expect_t exp;
        exp = expected.pop_front();
        if (!released) fail("done before the release");
        if (done_token != exp.token) fail("done for the wrong CTU");
        if (int'(done.cycles) != exp.cycles || done.budget_stop != exp.stopped)
          fail($sformatf(
               "CTU (%0d,%0d): %0d cycles stop %0d, expected %0d stop %0d",
               exp.token.ctu_x,
               exp.token.ctu_y,
               done.cycles,
               done.budget_stop,
               exp.cycles,
               exp.stopped
               ));
        ctus_checked++;
        visits_checked += exp.visits.size();
        if (exp.stopped) stops_seen++;
      end
      transpose_index = 0;
      visit_index = 0;
      move_shifts = 0;
      released = 1'b0;
    end
    if (aborting) begin
      transpose_index = 0;
      visit_index = 0;
      move_shifts = 0;
      released = 1'b0;
    end
  end

  // Test sequence
  initial begin
    string scenario;
    #1 rst_n = 1'b0;
    job = '0;
    job_start = 1'b0;
    abort = 1'b0;
    microcode = '0;
    fetch_valid = 1'b0;
    fetch = '0;
    start = '0;
    prior = '0;
    start_ready = 1'b0;
    track_valid = 1'b0;
    track_unit = UnitD;
    cmd_ready = 1'b0;
    end_ready = 1'b0;
    done_ready = 1'b0;
    cycle = 0;
    errors = 0;
    busy_cycles = 0;
    aborting = 1'b0;
    ready_percent = 100;
    hv_timing = 1'b0;
    transpose_index = 0;
    visit_index = 0;
    move_shifts = 0;
    released = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    case (scenario)
      "random": for (int j = 0; j < NumJobs; j++) run_job(j);
      // Tiles at the left, middle and right of a 120-column picture, a one-column tile, the
      // last columns of a 128-column picture, 68 CTU rows, then random tiles
      "tile": begin
        run_tile(0, 1'b0, 120, 0, 3, 2, 1'b1);
        run_tile(1, 1'b0, 120, 117, 3, 2, 1'b1);
        run_tile(2, 1'b0, 120, 58, 4, 2, 1'b1);
        run_tile(3, 1'b1, 16, 5, 1, 3, 1'b1);
        run_tile(4, 1'b0, 128, 124, 4, 2, 1'b1);
        run_tile(5, 1'b0, 128, 127, 1, 68, 1'b1);
        run_tile(6, 1'b0, 128, 0, 1, 68, 1'b1);
        for (int j = 7; j < 13; j++) begin
          int picture_cols;
          int first;
          picture_cols = pick(1, 128);
          first = pick(0, picture_cols - 1);
          run_tile(j, pick(0, 4) == 0, picture_cols, first, pick(
                   1, picture_cols - first > 6 ? 6 : picture_cols - first), pick(1, 3), 1'b1);
        end
      end
      default:  fail({"unknown scenario ", scenario});
    endcase
    repeat (10) @(posedge clk);
    if (ctus_checked == 0 || visits_checked == 0) fail("nothing was checked");
    $display("tb_seq: %0d CTUs, %0d candidates, %0d budget stops, %0d drain candidates",
             ctus_checked, visits_checked, stops_seen, drains_seen);
    if (errors != 0) $fatal(1, "tb_seq: FAIL, %0d errors", errors);
    $display("tb_seq: PASS");
    $finish;
  end

  initial begin
    #(2 * TimeoutCycles);
    $fatal(1, "tb_seq: timeout");
  end

endmodule
