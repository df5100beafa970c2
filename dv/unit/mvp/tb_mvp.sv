// Predictor and tracker unit bench, checked against a model of the specification
module tb_mvp #(
    parameter tme_pkg::tme_cfg_t Cfg  = tme_pkg::TmeCfgSmall,
    parameter int unsigned       Lane = 0
);

  import tme_pkg::*;

  localparam int unsigned NumJobs = 5;
  localparam int unsigned Pus = Cfg.PusPerQuarter;
  localparam int unsigned PusD = Cfg.PusPerD;
  localparam int unsigned PusLane = Cfg.PusPerLane;
  localparam int unsigned TimeoutCycles = 4_000_000;

  typedef struct {
    int x;
    int y;
  } point_t;

  typedef struct {
    longint cost;
    int     mvd;
    int     x;
    int     y;
    int     sad;
    bit     seen;
  } best_t;

  typedef struct {
    int    cx;
    int    cy;
    best_t pu[PusLane];
  } result_t;

  logic                                           clk;
  logic                                           rst_n = 1'b1;
  job_t                                           job;
  logic                                           job_start;
  logic                                           abort;
  logic                                           start_valid;
  fetch_info_t                                    fetch;
  unit_start_t  [   NumUnits-1:0]                 start;
  logic                                           start_ready;
  imv_t         [   NumUnits-1:0]                 prior;
  logic                                           track_valid;
  unit_e                                          track_unit;
  logic                                           end_valid;
  logic                                           end_ready;
  logic                                           pu_valid;
  cand_tag_t                                      pu_tag;
  logic         [        Pus-1:0][RawSadBits-1:0] pu_sad;
  logic         [            5:0]                 lambda_qp;
  logic         [ LambdaBits-1:0]                 lambda;
  logic                                           mark_valid;
  mark_t                                          mark;
  logic                                           line_valid;
  line_update_t                                   line;
  logic                                           line_done;
  search_info_t                                   info;
  logic         [PuIndexBits-1:0]                 res_addr;
  pu_result_t                                     res;
  logic                                           res_release;

  tme_mvp #(
      .Cfg (Cfg),
      .Lane(Lane)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .abort_i      (abort),
      .start_valid_i(start_valid),
      .fetch_i      (fetch),
      .start_o      (start),
      .start_ready_o(start_ready),
      .prior_o      (prior),
      .track_valid_o(track_valid),
      .track_unit_o (track_unit),
      .end_valid_i  (end_valid),
      .end_ready_o  (end_ready),
      .pu_valid_i   (pu_valid),
      .pu_tag_i     (pu_tag),
      .pu_sad_i     (pu_sad),
      .lambda_qp_o  (lambda_qp),
      .lambda_i     (lambda),
      .mark_valid_i (mark_valid),
      .mark_i       (mark),
      .line_valid_i (line_valid),
      .line_i       (line),
      .line_done_i  (line_done),
      .info_o       (info),
      .res_addr_i   (res_addr),
      .res_o        (res),
      .res_release_i(res_release)
  );

  // The clock starts once the reset has been asserted
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

  int                       cycle;
  int                       errors;
  int                       ctus_checked;
  int                       results_checked;
  int                       tracks_seen;
  int                       lines_sent;
  int                       left_used;
  int                       above_used;
  int                       temporal_used;
  int                       left_cut;
  int                       right_cut;
  int                       edge_above_used;
  int                       tile_jobs;
  int                       slow_from;
  int                       slow_to;
  logic    [LambdaBits-1:0] lambda_table    [       NumQp];
  bit                       line_ok         [MaxBlockCols];
  point_t                   line_mv         [MaxBlockCols];
  bit                       marked          [  MaxCtuRows] [MaxCtuCols];
  result_t                  results         [           $];
  result_t                  previous;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("tb_mvp: %s", message);
  endtask

  function automatic int pick(int low, int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  // Register file lookup, one cycle
  always @(posedge clk) lambda <= lambda_table[lambda_qp>51?51 : lambda_qp];

  // Model: signed Exp-Golomb length
  function automatic int golomb_bits(int v);
    int u;
    int length;
    u = v > 0 ? 2 * v : 1 - 2 * v;
    length = 0;
    while (u > 1) begin
      u = u / 2;
      length++;
    end
    return 2 * length + 1;
  endfunction

  function automatic int to_integer(int quarter);
    return (quarter + 2) >>> 2;
  endfunction

  function automatic int scale_temporal(int v, int factor);
    int scaled;
    scaled = (v * factor + 128) >>> 8;
    if (scaled > 2047) return 2047;
    if (scaled < -2048) return -2048;
    return scaled;
  endfunction

  function automatic int pu_base(int unit);
    return unit == 0 ? 0 : PusD + (unit - 1) * Pus;
  endfunction

  // Tracker order: cost, MVD size, mv.y, mv.x
  function automatic bit better(best_t a, best_t b);
    if (!b.seen) return 1;
    if (a.cost != b.cost) return a.cost < b.cost;
    if (a.mvd != b.mvd) return a.mvd < b.mvd;
    if (a.y != b.y) return a.y < b.y;
    return a.x < b.x;
  endfunction

  // One CTU: predictors, candidates, results
  task automatic run_ctu(int cx, int cy, int index);
    point_t  left           [NumUnits];
    bit      left_ok;
    point_t  mvp            [NumUnits];
    point_t  spatial        [NumUnits];
    point_t  temporal       [NumUnits];
    int      qp;
    int      lambda_value;
    result_t result;
    int      lines_at_start;
    int      candidates;
    int      tracked_before;
    int      gap;

    // Fetch token with random QP and temporal entries
    qp = pick(0, 63);
    fetch = '0;
    fetch.token.ctu_x = CtuColBits'(cx);
    fetch.token.ctu_y = CtuRowBits'(cy);
    fetch.qp = 6'(qp);
    for (int u = 0; u < NumUnits; u++) begin
      fetch.temporal[u].valid = 2'($urandom);
      for (int l = 0; l < 2; l++) begin
        int reach;
        reach = (pick(0, 3) == 0) ? 32767 : 600;
        fetch.temporal[u].mv[l] = '{x: 16'(pick(-reach, reach)), y: 16'(pick(-reach, reach))};
      end
    end
    start_valid = 1'b1;
    do @(posedge clk); while (!start_ready);
    lines_at_start = lines_sent;
    @(negedge clk);
    start_valid = 1'b0;

    // Wait rule, over the CTUs of the tile
    if (cy > 0) begin
      int need;
      need = index - int'(job.tile_cols) + ((cx < int'(job.tile_last_col)) ? 2 : 1);
      if (lines_at_start < need)
        fail($sformatf(
             "CTU (%0d,%0d) started after %0d line writes, needs %0d", cx, cy, lines_at_start, need
             ));
    end

    // Predictors of the model. Neighbours outside the tile are unavailable.
    left_ok = cx > int'(job.tile_first_col) && !marked[cy][cx-1];
    if (cx == int'(job.tile_first_col) && cx > 0) left_cut++;
    if (cy > 0 && cx == int'(job.tile_last_col) && cx + 1 < int'(job.ctu_cols)) right_cut++;
    for (int u = 0; u < NumUnits; u++) begin
      int     col;
      int     bx;
      int     by;
      bit     above_ok;
      bit     temporal_ok;
      point_t above;
      int     source;
      source  = (u == 0) ? 0 : (u <= 2) ? pu_base(2) : pu_base(4);
      left[u] = '{4 * previous.pu[source].x, 4 * previous.pu[source].y};
      if (u == 0) col = (cx < int'(job.tile_last_col)) ? 4 * cx + 4 : 4 * cx + 3;
      else col = 4 * cx + 2 * ((u - 1) % 2) + 1;
      above_ok = cy > 0 && col < int'(job.block_cols) && line_ok[col];
      above = line_mv[col];
      bx = (u == 0) ? 4 * cx + 2 : 4 * cx + 2 * ((u - 1) % 2) + 1;
      by = (u == 0) ? 4 * cy + 2 : 4 * cy + 2 * ((u - 1) / 2) + 1;
      temporal_ok = job.temporal && fetch.temporal[u].valid[Lane] && bx < int'(job.block_cols) &&
          by < int'(job.block_rows);
      temporal[u] = '{0, 0};
      if (temporal_ok) begin
        temporal[u].x =
            scale_temporal(int'(fetch.temporal[u].mv[Lane].x), int'($signed(job.tscale[Lane])));
        temporal[u].y =
            scale_temporal(int'(fetch.temporal[u].mv[Lane].y), int'($signed(job.tscale[Lane])));
      end
      if (left_ok) begin
        mvp[u] = left[u];
        spatial[u] = left[u];
        left_used++;
      end else if (above_ok) begin
        mvp[u] = above;
        spatial[u] = above;
        above_used++;
        if (u == 0 && cx == int'(job.tile_last_col) && cx + 1 < int'(job.ctu_cols))
          edge_above_used++;
      end else begin
        mvp[u] = temporal[u];
        spatial[u] = '{0, 0};
        if (temporal_ok) temporal_used++;
      end
      if (int'(start[u].mvp.x) != to_integer(
              mvp[u].x
          ) || int'(start[u].mvp.y) != to_integer(
              mvp[u].y
          ) || int'(start[u].spatial.x) != to_integer(
              spatial[u].x
          ) || int'(start[u].spatial.y) != to_integer(
              spatial[u].y
          ) || int'(start[u].temporal.x) != to_integer(
              temporal[u].x
          ) || int'(start[u].temporal.y) != to_integer(
              temporal[u].y
          ))
        fail($sformatf(
             "CTU (%0d,%0d) unit %0d: starts mvp (%0d,%0d) spatial (%0d,%0d) temporal (%0d,%0d), expected quarter mvp (%0d,%0d) spatial (%0d,%0d) temporal (%0d,%0d)",
             cx,
             cy,
             u,
             start[u].mvp.x,
             start[u].mvp.y,
             start[u].spatial.x,
             start[u].spatial.y,
             start[u].temporal.x,
             start[u].temporal.y,
             mvp[u].x,
             mvp[u].y,
             spatial[u].x,
             spatial[u].y,
             temporal[u].x,
             temporal[u].y
             ));
      if (int'(info.mvp[u].x) != mvp[u].x || int'(info.mvp[u].y) != mvp[u].y)
        fail($sformatf(
             "CTU (%0d,%0d) unit %0d: info MVP (%0d,%0d), expected (%0d,%0d)",
             cx,
             cy,
             u,
             info.mvp[u].x,
             info.mvp[u].y,
             mvp[u].x,
             mvp[u].y
             ));
    end
    lambda_value = int'(lambda_table[qp>51?51 : qp]);
    if (int'(info.qp) != (qp > 51 ? 51 : qp) || int'(info.lambda) != lambda_value)
      fail($sformatf(
           "CTU (%0d,%0d): QP %0d lambda %0d, expected %0d and %0d",
           cx,
           cy,
           info.qp,
           info.lambda,
           qp,
           lambda_value
           ));

    // Candidates: a few passes per unit, revisits and ties included
    result.cx = cx;
    result.cy = cy;
    foreach (result.pu[p]) result.pu[p].seen = 0;
    candidates = 0;
    tracked_before = tracks_seen;
    gap = Cfg.SadPasses;
    for (int pass = 0; pass < 2 * NumUnits; pass++) begin
      int unit;
      int count;
      unit  = pass % NumUnits;
      count = pick(1, 12);
      for (int c = 0; c < count; c++) begin
        int x;
        int y;
        int bits;
        int mvd_x;
        int mvd_y;
        x = pick(-8, 8) * (pick(0, 5) == 0 ? 16 : 1);
        y = pick(-8, 8) * (pick(0, 5) == 0 ? 8 : 1);
        if (x > 127) x = 127;
        if (x < -128) x = -128;
        if (y > 63) y = 63;
        if (y < -64) y = -64;
        mvd_x = 4 * x - mvp[unit].x;
        mvd_y = 4 * y - mvp[unit].y;
        bits = golomb_bits(mvd_x) + golomb_bits(mvd_y);
        pu_tag = '0;
        pu_tag.unit = unit_e'(unit);
        pu_tag.mv = '{x: ImvBits'(x), y: ImvBits'(y)};
        for (int k = 0; k < Pus; k++) begin
          int    raw;
          best_t entry;
          raw = (pick(0, 3) == 0) ? pick(0, 40000) : 64 * pick(0, 6);
          pu_sad[k] = RawSadBits'(raw);
          if (unit == 0 && k >= PusD) continue;
          entry.sad = raw * (unit == 0 ? 32 : 8);
          entry.cost = longint'(entry.sad) + ((longint'(lambda_value) * bits + 8) >>> 4);
          entry.mvd = (mvd_x < 0 ? -mvd_x : mvd_x) + (mvd_y < 0 ? -mvd_y : mvd_y);
          entry.x = x;
          entry.y = y;
          entry.seen = 1;
          if (better(entry, result.pu[pu_base(unit)+k])) result.pu[pu_base(unit)+k] = entry;
        end
        pu_valid = 1'b1;
        @(negedge clk);
        pu_valid = 1'b0;
        pu_sad   = '0;
        repeat (gap - 1 + (pick(0, 3) == 0 ? pick(0, 5) : 0)) @(negedge clk);
        candidates++;
      end
    end

    // End of search once every candidate is tracked
    while (tracks_seen - tracked_before < candidates) @(negedge clk);
    for (int u = 0; u < NumUnits; u++) begin
      best_t best;
      best = result.pu[pu_base(u)];
      if (int'(prior[u].x) != best.x || int'(prior[u].y) != best.y)
        fail($sformatf(
             "CTU (%0d,%0d) unit %0d: prior (%0d,%0d), expected (%0d,%0d)",
             cx,
             cy,
             u,
             prior[u].x,
             prior[u].y,
             best.x,
             best.y
             ));
    end
    end_valid = 1'b1;
    do @(posedge clk); while (!end_ready);
    @(negedge clk);
    end_valid = 1'b0;
    results.push_back(result);
    previous = result;

    // Settled mark of this CTU
    marked[cy][cx] = pick(0, 4) == 0;
    mark = '0;
    mark.ctu_x = CtuColBits'(cx);
    mark.ctu_y = CtuRowBits'(cy);
    mark.marked = marked[cy][cx];
    mark_valid = 1'b1;
    @(negedge clk);
    mark_valid = 1'b0;
  endtask

  // Output stage: read and check every PU, write the line buffer, release
  task automatic output_stage(int count, bit slow);
    for (int n = 0; n < count; n++) begin
      result_t expected;
      int      delay;
      while (results.size() == 0) @(negedge clk);
      delay = (slow || (n >= slow_from && n < slow_to)) ? pick(300, 1500) : pick(0, 60);
      repeat (delay) @(negedge clk);
      expected = results.pop_front();
      for (int p = 0; p < PusLane; p++) begin
        best_t best;
        res_addr = PuIndexBits'(p);
        @(negedge clk);
        best = expected.pu[p];
        if (int'(res.mv.x) != 4 * best.x || int'(res.mv.y) != 4 * best.y ||
            int'(res.sad) != best.sad || longint'(res.cost) != best.cost || res.satd != '0 ||
            res.refined || res.satd_valid)
          fail($sformatf(
               "CTU (%0d,%0d) PU %0d: mv (%0d,%0d) sad %0d cost %0d, expected (%0d,%0d) %0d %0d",
               expected.cx,
               expected.cy,
               p,
               res.mv.x,
               res.mv.y,
               res.sad,
               res.cost,
               4 * best.x,
               4 * best.y,
               best.sad,
               best.cost
               ));
        results_checked++;
      end
      for (int b = 0; b < 4; b++) begin
        int col;
        col = 4 * expected.cx + b;
        if (col >= int'(job.block_cols)) break;
        line = '0;
        line.block_col = 9'(col);
        line.valid = 2'($urandom);
        line.mv_x[Lane] = 16'(pick(-512, 508));
        line.mv_y[Lane] = 16'(pick(-256, 252));
        line_ok[col] = line.valid[Lane];
        line_mv[col] = '{int'($signed(line.mv_x[Lane])), int'($signed(line.mv_y[Lane]))};
        line_valid = 1'b1;
        @(negedge clk);
        line_valid = 1'b0;
      end
      line_done = 1'b1;
      @(negedge clk);
      line_done = 1'b0;
      lines_sent++;
      res_release = 1'b1;
      @(negedge clk);
      res_release = 1'b0;
      ctus_checked++;
    end
  endtask

  always @(posedge clk) if (track_valid) tracks_seen++;

  // Job fields and the tile as the register block resolves them, a count of 0 running through
  // the picture's last CTU column
  task automatic set_job(int index, int width, int height, int first, int count);
    int cols;
    int rows;
    cols = (width + 63) / 64;
    rows = (height + 63) / 64;
    job = '0;
    job.tag = 16'(index);
    job.width = WidthBits'(width);
    job.height = HeightBits'(height);
    job.ctu_cols = CtuColCountBits'(cols);
    job.ctu_rows = CtuRowCountBits'(rows);
    job.block_cols = BlockColCountBits'((width + 15) / 16);
    job.block_rows = BlockRowCountBits'((height + 15) / 16);
    job.tile_first_col = CtuColBits'(first);
    job.tile_col_count = 8'(count);
    job.tile_cols = CtuColCountBits'(count == 0 ? cols - first : count);
    job.tile_last_col = CtuColBits'(first + int'(job.tile_cols) - 1);
    job.tile_ctus = CtuCountBits'(int'(job.tile_cols) * rows);
  endtask

  // The tile's CTUs in the tile scan, beside the output stage
  task automatic run_tile(int index, bit slow);
    int first;
    int cols;
    int rows;
    first = int'(job.tile_first_col);
    cols  = int'(job.tile_cols);
    rows  = int'(job.ctu_rows);
    foreach (line_ok[c]) line_ok[c] = 0;
    lines_sent = 0;
    $display("tb_mvp: job %0d, %0dx%0d, tile %0d+%0d, temporal %0d", index, job.width, job.height,
             first, cols, job.temporal);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    fork
      for (int cy = 0; cy < rows; cy++) begin
        for (int cx = 0; cx < cols; cx++) run_ctu(first + cx, cy, cy * cols + cx);
      end
      output_stage(cols * rows, slow);
    join
  endtask

  task automatic draw_job_values();
    job.temporal  = pick(0, 3) != 0;
    job.tscale[0] = 16'(pick(0, 3) == 0 ? pick(-32768, 32767) : pick(-600, 600));
    job.tscale[1] = 16'(pick(0, 3) == 0 ? pick(-32768, 32767) : pick(-600, 600));
    foreach (lambda_table[q])
      lambda_table[q] = LambdaBits'(pick(0, 3) == 0 ? pick(0, 65535) : pick(0, 400));
  endtask

  task automatic run_job(int index);
    int cols;
    int rows;
    int width;
    int height;
    cols   = (index % 2 == 1) ? pick(1, 2) : pick(1, 6);
    rows   = pick(1, 3);
    width  = 64 * cols - 8 * pick(0, 7);
    height = 64 * rows - 8 * pick(0, 7);
    set_job(index, width, height, 0, 0);
    draw_job_values();
    run_tile(index, index % 2 == 1);
  endtask

  // A tile job of a picture of cols x rows CTUs, its last column and row cut by up to 56 samples
  task automatic run_tile_job(int cols, int rows, int first, int count, bit slow);
    int width;
    int height;
    width  = 64 * cols - (cols < MaxCtuCols ? 8 * pick(0, 7) : 0);
    height = 64 * rows - (rows < MaxCtuRows ? 8 * pick(0, 7) : 0);
    set_job(NumJobs + tile_jobs, width, height, first, count);
    draw_job_values();
    run_tile(NumJobs + tile_jobs, slow);
    tile_jobs++;
  endtask

  // Tiles at the left, middle and right, one-column tiles, a picture of 68 CTU rows and pictures
  // wider than 4096 samples. Jobs follow each other without a reset, so every tile starts from
  // the line buffer and marks of a job with another tile.
  task automatic run_tiles();
    run_tile_job(6, 3, 0, 2, 1);
    run_tile_job(6, 3, 2, 2, 0);
    run_tile_job(6, 3, 4, 0, 1);
    run_tile_job(6, 3, 3, 1, 0);
    run_tile_job(6, 3, 5, 1, 1);
    run_tile_job(3, MaxCtuRows, 1, 1, 0);
    run_tile_job(MaxCtuCols, 2, MaxTileCtuCols, MaxTileCtuCols, 0);
    run_tile_job(120, 2, 0, 60, 1);
    run_tile_job(120, 2, 60, 0, 0);
    run_tile_job(MaxCtuCols, 3, MaxCtuCols - 1, 1, 1);
    run_tile_job(MaxCtuCols - 1, 2, 99, 0, 0);

    // The widest tile over the tallest picture has more CTUs than 12 bits count, and the output
    // stage lags around the 4096th, where the wait rule would first go wrong with a narrow count
    slow_from = 4096 - 2 * MaxTileCtuCols;
    slow_to   = 4096 + 2 * MaxTileCtuCols;
    run_tile_job(MaxCtuCols, MaxCtuRows, 30, MaxTileCtuCols, 0);
    slow_from = 0;
    slow_to   = 0;
    for (int n = 0; n < 4; n++) begin
      int cols;
      int first;
      cols  = pick(2, 10);
      first = pick(0, cols - 1);
      run_tile_job(cols, pick(2, 4), first, pick(0, 1) == 0 ? 0 : pick(1, cols - first), n % 2);
    end
  endtask

  initial begin
    string scenario;
    #1 rst_n = 1'b0;
    job = '0;
    job_start = 1'b0;
    abort = 1'b0;
    start_valid = 1'b0;
    fetch = '0;
    end_valid = 1'b0;
    pu_valid = 1'b0;
    pu_tag = '0;
    pu_sad = '0;
    mark_valid = 1'b0;
    mark = '0;
    line_valid = 1'b0;
    line = '0;
    line_done = 1'b0;
    res_addr = '0;
    res_release = 1'b0;
    cycle = 0;
    errors = 0;
    left_cut = 0;
    right_cut = 0;
    edge_above_used = 0;
    tile_jobs = 0;
    slow_from = 0;
    slow_to = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    foreach (lambda_table[q]) lambda_table[q] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int j = 0; j < NumJobs; j++) run_job(j);
    if (scenario == "tile") run_tiles();
    repeat (10) @(negedge clk);
    if (ctus_checked == 0 || results_checked == 0) fail("nothing was checked");
    if (scenario == "tile" && (left_cut == 0 || right_cut == 0 || edge_above_used == 0))
      fail($sformatf(
           "tile edges not exercised: %0d left, %0d above-right cut, %0d above at the edge",
           left_cut,
           right_cut,
           edge_above_used
           ));
    if (scenario == "tile")
      $display(
          "tb_mvp: %0d tile jobs, left cut %0d, above-right cut %0d, above at the edge %0d",
          tile_jobs,
          left_cut,
          right_cut,
          edge_above_used
      );
    $display("tb_mvp: %0d CTUs, %0d PU results, MVPs from left %0d, above %0d, temporal %0d",
             ctus_checked, results_checked, left_used, above_used, temporal_used);
    if (errors != 0) $fatal(1, "tb_mvp: FAIL, %0d errors", errors);
    $display("tb_mvp: PASS");
    $finish;
  end

  initial begin
    #(2 * TimeoutCycles);
    $fatal(1, "tb_mvp: timeout");
  end

endmodule
