// Sequencer model for the unit bench: lattice, snake order, cycle accounting, stop and drain
package tb_seq_model_pkg;

  import tme_pkg::*;

  typedef struct {
    int x;
    int y;
  } point_t;

  typedef struct {
    int unit;
    int x;
    int y;
    int step;
    bit drain;
    bit first;
    int shifts;
  } visit_t;

  typedef struct {
    point_t spatial[NumUnits];
    point_t temporal[NumUnits];
    point_t mvp[NumUnits];
  } predictors_t;

  // Stand-in for the SAD tree and trackers: a scrambled score with many ties, then raster order
  function automatic longint score(int unit, int x, int y, int salt);
    int unsigned h;
    h = 32'(unit) * 32'd73856093 ^ 32'(x + 1000) * 32'd19349663 ^ 32'(y + 1000) * 32'd83492791 ^
        32'(salt);
    h = h ^ (h >> 13);
    h = h * 32'h5bd1e995;
    h = h ^ (h >> 15);
    return (longint'(h % 23) << 24) | (longint'(y + 2048) << 12) | longint'(x + 2048);
  endfunction

  function automatic int ceil_half(int value);
    if (value < 0) value = -value;
    return (value + 1) / 2;
  endfunction

  // Nearest point of the same parity inside [low, high]
  function automatic int clamp_keep_parity(int value, int low, int high);
    if (value < low) return ((low - value) % 2 == 0) ? low : low + 1;
    if (value > high) return ((value - high) % 2 == 0) ? high : high - 1;
    return value;
  endfunction

  function automatic point_t start_point(step_t word, int unit, int range_x, int range_y,
                                         predictors_t pred, point_t prior);
    point_t base;
    point_t result;
    case (word.src)
      3'd1: base = pred.spatial[unit];
      3'd2: base = pred.temporal[unit];
      3'd3: base = pred.mvp[unit];
      3'd4: base = prior;
      default: base = '{0, 0};
    endcase
    result.x = clamp_keep_parity(base.x + int'(word.off_x), -range_x, range_x - 1);
    result.y = clamp_keep_parity(base.y + int'(word.off_y), -range_y, range_y - 1);
    return result;
  endfunction

  // Every point of the hexagon inside the range, rows from the top, in snake order
  function automatic void hexagon(point_t start, int lattice, int half_w, int half_h, int corner,
                                  int range_x, int range_y, ref point_t points[$]);
    int row_number;
    points.delete();
    row_number = 0;
    for (int dy = -half_h; dy <= half_h; dy++) begin
      int     y;
      int     width;
      int     cut;
      point_t row   [$];
      y = start.y + dy;
      if (dy % lattice != 0 || y < -range_y || y >= range_y) continue;
      cut   = corner - (half_h - (dy < 0 ? -dy : dy));
      width = half_w - (cut > 0 ? cut : 0);
      for (int dx = -width; dx <= width; dx++) begin
        int x;
        x = start.x + dx;
        if (dx % lattice == 0 && x >= -range_x && x < range_x) row.push_back('{x, y});
      end
      if (row.size() == 0) continue;
      if (row_number % 2 == 1) row.reverse();
      foreach (row[i]) points.push_back(row[i]);
      row_number++;
    end
  endfunction

  // Runs one CTU of one lane. Returns the visits in order, the counted cycles and the stop flag.
  function automatic void run_ctu(program_t microcode, int range_x, int range_y, int budget,
                                  int eval_cycles, predictors_t pred, int salt,
                                  ref visit_t visits[$], output int cycles, output bit stopped);
    int     clock;
    bit     visited   [NumUnits];
    longint best      [NumUnits];
    point_t best_point[NumUnits];
    visits.delete();
    clock   = 0;
    cycles  = 0;
    stopped = 0;
    foreach (visited[u]) begin
      visited[u] = 0;
      best[u] = -1;
    end

    for (int step = 0; step < StepsPerProgram && !stopped; step++) begin
      step_t  word;
      point_t step_best[NumUnits];
      word = microcode[step];
      clock += 4;
      // Prior best covers earlier steps only
      foreach (step_best[u]) step_best[u] = best_point[u];
      for (int unit = 0; unit < NumUnits && !stopped; unit++) begin
        point_t start;
        point_t points  [$];
        int     lattice;
        lattice = (unit == 0) ? 2 : int'(word.rate);
        start   = start_point(word, unit, range_x, range_y, pred, step_best[unit]);
        hexagon(start, lattice, int'(word.half_w), int'(word.half_h), int'(word.corner), range_x,
                range_y, points);
        foreach (points[i]) begin
          visit_t visit;
          int     cost;
          visit = '{unit, points[i].x, points[i].y, step, 0, i == 0, 0};
          if (i == 0) begin
            cost = 32 + eval_cycles;
          end else begin
            visit.shifts = ceil_half(points[i].x - points[i-1].x) +
                ceil_half(points[i].y - points[i-1].y);
            cost = visit.shifts - 1 + eval_cycles;
          end
          if (clock + cost > budget) begin
            stopped = 1;
            break;
          end
          clock += cost;
          cycles = clock;
          visits.push_back(visit);
          visited[unit] = 1;
          if (best[unit] < 0 || score(unit, visit.x, visit.y, salt) < best[unit]) begin
            best[unit] = score(unit, visit.x, visit.y, salt);
            best_point[unit] = points[i];
          end
        end
      end
      if (word.last) break;
    end

    // Drain: step-1 start of every unit left without a visit
    if (stopped) begin
      for (int unit = 0; unit < NumUnits; unit++) begin
        if (!visited[unit]) begin
          point_t start;
          start = start_point(microcode[0], unit, range_x, range_y, pred, '{0, 0});
          visits.push_back('{unit, start.x, start.y, 0, 1, 1, 0});
        end
      end
    end
  endfunction

endpackage
