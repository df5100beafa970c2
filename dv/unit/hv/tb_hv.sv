// Unit testbench of tme_hv against a direct model of the array
module tb_hv #(
    parameter bit Large = 1'b0,
    parameter bit Tile  = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Tile ? TmeCfgTile : Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int Dim = QuarterSize;
  localparam int Passes = Cfg.SadPasses;
  localparam int SadDim = Cfg.SadDim;
  localparam int RangeX = Cfg.RangeX;
  localparam int RangeY = Cfg.RangeY;
  localparam int Side = RangeX / StripCols;
  localparam int BusBytes = Cfg.AxiDataBits / 8;
  localparam int HSlots = Cfg.HSlots;
  localparam int ReloadCycles = 32;
  localparam int FillWait = 72;
  localparam int OutputWait = 100;
  localparam int HalfPeriod = 5;
  localparam longint MaxCycles = 4_000_000;
  localparam int MaxReports = 20;
  localparam int MaxCtus = 15;
  localparam int MaxTileCtus = 80;

  typedef logic [TruncBits-1:0] sample_t;

  typedef struct {
    cand_tag_t tag;
    int        cx;
    int        cy;
    longint    cycle;
  } expect_t;

  typedef enum int {
    EndNormal,
    EndAbort,
    EndReset
  } end_e;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  job_t job = '0;
  logic job_start = 1'b0;
  logic abort = 1'b0;
  logic beat_valid = 1'b0;
  hv_beat_t beat = '0;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  arr_cmd_t cmd = '0;
  logic sad_valid;
  logic [1:0] sad_pass;
  cand_tag_t sad_tag;
  logic [SadDim-1:0][SadDim-1:0][TruncBits-1:0] sad_ref;
  logic [SadDim-1:0][SadDim-1:0][TruncBits-1:0] sad_src;

  tme_hv #(
      .Cfg (Cfg),
      .Lane(0)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .job_i       (job),
      .job_start_i (job_start),
      .abort_i     (abort),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .sad_valid_o (sad_valid),
      .sad_pass_o  (sad_pass),
      .sad_tag_o   (sad_tag),
      .sad_ref_o   (sad_ref),
      .sad_src_o   (sad_src)
  );

  always #(HalfPeriod) clk = ~clk;

  // Picture and bookkeeping
  longint cycle = 0;
  int errors = 0;
  int width;
  int height;
  bit bit10;
  int cols;
  int rows;
  int tile_first;
  int tile_last;
  int tile_cols;
  int ctus;
  int ref_pic[];
  int src_pic[];
  expect_t expected[$];
  int next_pass = 0;
  int h_next = 0;
  int landed = 0;
  longint landed_cycle[MaxTileCtus];
  int h_strip[HSlots];
  int h_row[HSlots];
  int searched = 0;
  bit stopping = 1'b0;

  // Coverage counters, reported at the end
  int checked = 0;
  int reloads = 0;
  int shifts[3][2][2];
  int transposed = 0;
  int edge_reloads = 0;
  int cost_checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Model
  function automatic int clip(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  // Tile scan, and the strips that a CTU's fetch brings to the H ring: for the first CTU of a
  // tile row every strip of its search window, for the others the strip Side to the right, all
  // only inside the picture
  function automatic int ctu_x_of(int k);
    return tile_first + k % tile_cols;
  endfunction

  function automatic int ctu_y_of(int k);
    return k / tile_cols;
  endfunction

  function automatic int first_strip(int cx);
    return (cx == tile_first) ? clip(cx - Side, 0, cols - 1) : cx + Side;
  endfunction

  function automatic int last_strip(int cx);
    return (cx + Side < cols) ? cx + Side : cols - 1;
  endfunction

  function automatic sample_t truncate(int value);
    return sample_t'(bit10 ? value >> 5 : value >> 3);
  endfunction

  function automatic sample_t ref_at(int x, int y);
    return truncate(ref_pic[clip(y, 0, height-1)*width+clip(x, 0, width-1)]);
  endfunction

  function automatic sample_t src_at(int x, int y);
    return truncate(src_pic[clip(y, 0, height-1)*width+clip(x, 0, width-1)]);
  endfunction

  // Picture position of block sample (row, col) of a unit at an MV
  function automatic void unit_point(expect_t entry, int row, int col, bit with_mv, output int x,
                                     output int y);
    int qx = (entry.tag.unit == UnitQ1 || entry.tag.unit == UnitQ3) ? 1 : 0;
    int qy = (entry.tag.unit == UnitQ2 || entry.tag.unit == UnitQ3) ? 1 : 0;
    int mx = with_mv ? int'(entry.tag.mv.x) : 0;
    int my = with_mv ? int'(entry.tag.mv.y) : 0;
    if (entry.tag.unit == UnitD) begin
      x = 64 * entry.cx + mx + 2 * col;
      y = 64 * entry.cy + my + 2 * row;
    end else begin
      x = 64 * entry.cx + 32 * qx + mx + col;
      y = 64 * entry.cy + 32 * qy + my + row;
    end
  endfunction

  // Beats as the window sends them
  function automatic int sample_of(bit source, int x, int y);
    return source ? src_pic[y*width+x] : ref_pic[y*width+x];
  endfunction

  function automatic hv_beat_t make_beat(hv_kind_e kind, int slot, int strip, int cx, int cy,
                                         int row, int index, bit row_end, bit last, int x0, int y,
                                         int count);
    hv_beat_t result;
    int per_beat = bit10 ? BusBytes / 2 : BusBytes;
    result.kind = kind;
    result.slot = 3'(slot);
    result.strip = CtuColBits'(strip);
    result.ctu_x = CtuColBits'(cx);
    result.ctu_y = CtuRowBits'(cy);
    result.row = 8'(row);
    result.beat = 2'(index);
    result.row_end = row_end;
    result.last = last;
    for (int word = 0; word < AxiMaxDataBits / 32; word++) result.data[32*word+:32] = $urandom;
    for (int k = 0; k < per_beat; k++) begin
      int col = index * per_beat + k;
      if (col < count) begin
        int value = sample_of(kind == HvSource, x0 + col, y);
        if (bit10) result.data[16*k+:10] = 10'(value);
        else result.data[8*k+:8] = 8'(value);
      end
    end
    return result;
  endfunction

  task automatic drive_beat(hv_beat_t value);
    @(negedge clk);
    beat_valid = 1'b1;
    beat = value;
    @(posedge clk);
    #1 beat_valid = 1'b0;
    repeat ($urandom_range(3) == 0 ? $urandom_range(1, 3) : 0) @(negedge clk);
  endtask

  // Strips and source of one CTU, interleaved at random. A strip waits for an H slot that the
  // search of the CTU before does not read, as the window's ring does.
  task automatic send_ctu(int k, int cx, int cy, int buffer);
    hv_beat_t strips[$];
    hv_beat_t source[$];
    int first = first_strip(cx);
    int last = last_strip(cx);
    int bytes = bit10 ? 2 : 1;
    int source_rows = (height - 64 * cy < 64) ? height - 64 * cy : 64;
    int source_cols = (width - 64 * cx < 64) ? width - 64 * cx : 64;
    int source_beats = (source_cols * bytes + BusBytes - 1) / BusBytes;
    for (int strip = first; strip <= last && strip < cols; strip++) begin
      int strip_cols = (width - 64 * strip < 64) ? width - 64 * strip : 64;
      int strip_beats = (strip_cols * bytes + BusBytes - 1) / BusBytes;
      int top = 64 * cy - RangeY - 3;
      int low = top < 0 ? 0 : top;
      int high = (64 * cy + 63 + RangeY + 4 > height - 1) ? height - 1 : 64 * cy + 63 + RangeY + 4;
      while (k > 0 && searched < k && h_row[h_next] == ctu_y_of(
          k - 1
      ) && h_strip[h_next] >= ctu_x_of(
          k - 1
      ) - Side && h_strip[h_next] <= ctu_x_of(
          k - 1
      ) + Side && !stopping) begin
        @(negedge clk);
      end
      h_strip[h_next] = strip;
      h_row[h_next]   = cy;
      for (int y = low; y <= high; y++) begin
        for (int index = 0; index < strip_beats; index++) begin
          strips.push_back(make_beat(
                           HvStrip,
                           h_next,
                           strip,
                           cx,
                           cy,
                           y - top,
                           index,
                           index == strip_beats - 1,
                           y == high,
                           64 * strip,
                           y,
                           strip_cols
                           ));
        end
      end
      h_next = (h_next + 1) % HSlots;
    end
    for (int row = 0; row < source_rows; row++) begin
      for (int index = 0; index < source_beats; index++) begin
        source.push_back(make_beat(
                         HvSource,
                         buffer,
                         0,
                         cx,
                         cy,
                         row,
                         index,
                         index == source_beats - 1,
                         row == source_rows - 1,
                         64 * cx,
                         64 * cy + row,
                         source_cols
                         ));
      end
    end
    while ((strips.size() != 0 || source.size() != 0) && !stopping) begin
      if (source.size() == 0 || (strips.size() != 0 && $urandom_range(3) != 0)) begin
        drive_beat(strips.pop_front());
      end else begin
        drive_beat(source.pop_front());
      end
    end
  endtask

  // The window fetches CTU k once the search of CTU k-2 is over
  task automatic fetch_all();
    for (int ctu = 0; ctu < ctus && !stopping; ctu++) begin
      while (searched + 1 < ctu && !stopping) @(negedge clk);
      send_ctu(ctu, ctu_x_of(ctu), ctu_y_of(ctu), ctu % 2);
      landed_cycle[ctu] = cycle;
      landed = ctu + 1;
    end
  endtask

  // Commands as the sequencer sends them, back to back where it can
  longint last_accept;
  longint reload_accept;
  int last_cost;

  task automatic send_cmd(arr_cmd_t value, bit chained, int cost);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = value;
    while ((!cmd_ready || !rst_n) && !stopping) @(negedge clk);
    if (stopping) begin
      cmd_valid = 1'b0;
      return;
    end
    if (chained) begin
      cost_checks++;
      if (cycle - last_accept != longint'(last_cost)) begin
        errors++;
        $error("cycle %0d: %s taken %0d cycles after the one before, expected %0d", cycle,
               value.op.name(), cycle - last_accept, last_cost);
      end
    end
    last_accept = cycle;
    last_cost   = cost;
    if (value.op == ArrReload) reload_accept = cycle;
    if (value.op != ArrTranspose && value.op != ArrRelease && value.eval) begin
      expect_t entry;
      entry.tag = value.tag;
      entry.cx = int'(value.ctu_x);
      entry.cy = int'(value.ctu_y);
      entry.cycle = cycle;
      expected.push_back(entry);
    end
    @(posedge clk);
    #1 cmd_valid = 1'b0;
  endtask

  function automatic arr_cmd_t make_cmd(arr_op_e op, int cx, int cy);
    arr_cmd_t value;
    value = '0;
    value.op = op;
    value.ctu_x = CtuColBits'(cx);
    value.ctu_y = CtuRowBits'(cy);
    value.tag.step = 3'($urandom);
    value.tag.drain = 1'($urandom);
    return value;
  endfunction

  function automatic int pick(int low, int high);
    int draw = $urandom_range(9);
    if (draw == 0) return low;
    if (draw == 1) return high;
    return low + int'($urandom_range(high - low));
  endfunction

  // One unit pass: a reload, then a random walk down, left and right inside
  // the range, with some moves left unevaluated
  task automatic unit_pass(int cx, int cy, inout bit chained);
    arr_cmd_t value = make_cmd(ArrReload, cx, cy);
    unit_e unit = unit_e'($urandom_range(4));
    int step = (unit == UnitD) ? 2 : 1;
    int mx = pick(-RangeX, RangeX - 1);
    int my = pick(-RangeY, RangeY - 1);
    int moves = $urandom_range(3) == 0 ? $urandom_range(60, 160) : $urandom_range(40);
    value.tag.unit = unit;
    value.tag.mv.x = 12'(mx);
    value.tag.mv.y = 12'(my);
    value.eval = $urandom_range(7) != 0;
    if (mx == -RangeX || mx == RangeX - 1 || my == -RangeY || my == RangeY - 1) edge_reloads++;
    send_cmd(value, chained, ReloadCycles + (value.eval ? Passes : 0));
    reloads++;
    chained = 1'b1;
    for (int move = 0; move < moves && !stopping; move++) begin
      arr_dir_e dir;
      arr_dir_e options[$];
      int count = $urandom_range(1, 2);
      int delta;
      for (int attempt = 0; attempt < 2 && options.size() == 0; attempt++) begin
        delta = step * count;
        if (my + delta <= RangeY - 1) options.push_back(DirDown);
        if (mx + delta <= RangeX - 1) options.push_back(DirRight);
        if (mx - delta >= -RangeX) options.push_back(DirLeft);
        if (options.size() == 0) count = 1;
      end
      if (options.size() == 0) break;
      dir = options[$urandom_range(options.size()-1)];
      case (dir)
        DirDown:  my += delta;
        DirRight: mx += delta;
        default:  mx -= delta;
      endcase
      value = make_cmd(ArrShift, cx, cy);
      value.dir = dir;
      value.two = count == 2;
      value.eval = $urandom_range(4) != 0;
      value.tag.unit = unit;
      value.tag.mv.x = 12'(mx);
      value.tag.mv.y = 12'(my);
      send_cmd(value, chained, value.eval ? Passes : 1);
      shifts[dir][count-1][value.eval]++;
    end
  endtask

  task automatic search_all();
    for (int ctu = 0; ctu < ctus && !stopping; ctu++) begin
      int cx = ctu_x_of(ctu);
      int cy = ctu_y_of(ctu);
      int strips = (first_strip(cx) <= last_strip(cx)) ? last_strip(cx) - first_strip(cx) + 1 : 0;
      int passes = $urandom_range(2, 6);
      bit chained = 1'b0;
      longint start;
      while ((landed <= ctu || cycle < landed_cycle[ctu] + FillWait) && !stopping) begin
        @(negedge clk);
      end
      send_cmd(make_cmd(ArrTranspose, cx, cy), 1'b0, 0);
      start = last_accept;
      transposed += strips;
      for (int pass = 0; pass < passes && !stopping; pass++) begin
        unit_pass(cx, cy, chained);
        if (pass == 0 && !stopping && strips != 0 &&
            reload_accept - start < 32 * (12 * strips + 1)) begin
          errors++;
          $error("cycle %0d: transposition of %0d strips took only %0d cycles", cycle, strips,
                 reload_accept - start);
        end
      end
      send_cmd(make_cmd(ArrRelease, cx, cy), 1'b1, 1);
      repeat (8) @(negedge clk);
      searched = ctu + 1;
    end
  endtask

  // Output checker. An abort or reset drops what was still in flight.
  logic abort_seen = 1'b0;

  always @(posedge clk) abort_seen <= abort;

  always @(negedge clk) begin
    if (!rst_n || abort_seen) begin
      expected.delete();
      next_pass = 0;
    end
    if (!rst_n) begin
      if (sad_valid !== 1'b0) begin
        errors++;
        $error("sad_valid_o is %b in reset", sad_valid);
      end
    end else if (sad_valid === 1'b1) begin
      if (expected.size() == 0) begin
        errors++;
        $error("cycle %0d: output without an evaluated command", cycle);
      end else begin
        expect_t entry;
        int row0;
        int col0;
        int bad;
        entry = expected[0];
        row0  = (next_pass / 2) * SadDim;
        col0  = (next_pass % 2) * SadDim;
        bad   = 0;
        if (sad_pass !== 2'(next_pass) || sad_tag !== entry.tag) begin
          errors++;
          $error("cycle %0d: pass %0d tag %h, expected pass %0d tag %h", cycle, sad_pass, sad_tag,
                 next_pass, entry.tag);
        end
        for (int row = 0; row < SadDim; row++) begin
          for (int col = 0; col < SadDim; col++) begin
            int x;
            int y;
            sample_t want;
            unit_point(entry, row0 + row, col0 + col, 1'b1, x, y);
            want = ref_at(x, y);
            if (sad_ref[row][col] !== want) begin
              bad++;
              if (bad <= 3 && errors < MaxReports) begin
                $error(
                    "cycle %0d: CTU (%0d,%0d) unit %0d mv (%0d,%0d) ref[%0d][%0d] = %0d, picture (%0d,%0d) gives %0d",
                    cycle, entry.cx, entry.cy, entry.tag.unit, entry.tag.mv.x, entry.tag.mv.y,
                    row0 + row, col0 + col, sad_ref[row][col], x, y, want);
              end
            end
            unit_point(entry, row0 + row, col0 + col, 1'b0, x, y);
            want = src_at(x, y);
            if (sad_src[row][col] !== want) begin
              bad++;
              if (bad <= 3 && errors < MaxReports) begin
                $error(
                    "cycle %0d: CTU (%0d,%0d) unit %0d src[%0d][%0d] = %0d, picture (%0d,%0d) gives %0d",
                    cycle, entry.cx, entry.cy, entry.tag.unit, row0 + row, col0 + col,
                    sad_src[row][col], x, y, want);
              end
            end
          end
        end
        if (bad != 0) errors++;
        checked++;
        next_pass++;
        if (next_pass == Passes) begin
          next_pass = 0;
          void'(expected.pop_front());
        end
      end
    end else begin
      if (sad_valid !== 1'b0) begin
        errors++;
        $error("cycle %0d: sad_valid_o is %b", cycle, sad_valid);
      end
      if (next_pass != 0) begin
        errors++;
        $error("cycle %0d: passes of one candidate not on consecutive cycles", cycle);
        next_pass = 0;
        void'(expected.pop_front());
      end
      if (expected.size() != 0 && cycle > expected[0].cycle + OutputWait) begin
        errors++;
        $error("cycle %0d: no output for the command taken at cycle %0d", cycle, expected[0].cycle);
        void'(expected.pop_front());
      end
    end
  end

  // Jobs
  task automatic start_job(int new_width, int new_height, bit new_bit10, bit at_once, int first = 0,
                           int count = 0);
    width = new_width;
    height = new_height;
    bit10 = new_bit10;
    cols = (width + 63) / 64;
    rows = (height + 63) / 64;
    tile_first = first;
    tile_cols = (count == 0) ? cols - first : count;
    tile_last = tile_first + tile_cols - 1;
    ctus = tile_cols * rows;
    foreach (h_strip[slot]) begin
      h_strip[slot] = -1;
      h_row[slot]   = -1;
    end
    ref_pic = new[width * height];
    src_pic = new[width * height];
    foreach (ref_pic[i]) ref_pic[i] = int'($urandom_range(bit10 ? 1023 : 255));
    foreach (src_pic[i]) src_pic[i] = int'($urandom_range(bit10 ? 1023 : 255));
    job = '0;
    job.width = WidthBits'(width);
    job.height = HeightBits'(height);
    job.bit10 = bit10;
    job.num_refs = 2'd1;
    job.ctu_cols = CtuColCountBits'(cols);
    job.ctu_rows = CtuRowCountBits'(rows);
    job.tile_first_col = CtuColBits'(first);
    job.tile_col_count = 8'(count);
    job.tile_cols = CtuColCountBits'(tile_cols);
    job.tile_last_col = CtuColBits'(tile_last);
    job.tile_ctus = CtuCountBits'(ctus);
    h_next = 0;
    landed = 0;
    searched = 0;
    stopping = 1'b0;
    expected.delete();
    next_pass = 0;
    $display("job %0dx%0d, %0d bits, tile %0d to %0d", width, height, bit10 ? 10 : 8, tile_first,
             tile_last);
    if (!at_once) @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // Runs a job to its end, or stops it at a random CTU by abort or reset
  task automatic run_job(end_e how);
    int stop_ctu = $urandom_range(ctus - 1);
    fork
      fetch_all();
      search_all();
      begin
        if (how != EndNormal) begin
          while (searched < stop_ctu) @(negedge clk);
          repeat ($urandom_range(50, 600)) @(negedge clk);
          // The sequencer and the window drop their requests as they see
          // the abort or reset
          if (how == EndAbort) begin
            abort = 1'b1;
            stopping = 1'b1;
            cmd_valid = 1'b0;
            beat_valid = 1'b0;
            @(negedge clk);
            abort = 1'b0;
          end else begin
            @(posedge clk);
            #1 rst_n = 1'b0;
            stopping   = 1'b1;
            cmd_valid  = 1'b0;
            beat_valid = 1'b0;
          end
        end
      end
    join
    beat_valid = 1'b0;
    cmd_valid  = 1'b0;
    if (how == EndNormal) begin
      repeat (OutputWait) @(negedge clk);
      if (expected.size() != 0) begin
        errors++;
        $error("job ended with %0d outputs missing", expected.size());
      end
    end else begin
      expected.delete();
      next_pass = 0;
      repeat (3) @(negedge clk);
      if (how == EndReset) begin
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
  endtask

  function automatic int random_size(int low, int high);
    return 8 * int'($urandom_range(low / 8, high / 8));
  endfunction

  task automatic random_job(end_e how, bit at_once);
    int new_width;
    int new_height;
    do begin
      new_width  = random_size(8, 448);
      new_height = random_size(8, 320);
    end while (((new_width + 63) / 64) * ((new_height + 63) / 64) > MaxCtus);
    start_job(new_width, new_height, Large ? 1'($urandom) : 1'b0, at_once);
    run_job(how);
  endtask

  // Tiles at the left, in the middle and at the right, a one-column tile, tiles past CTU column
  // 64 and at the right edge of a picture 8184 wide, where the windows reach past sample 8191,
  // a picture of 68 CTU rows, and an abort in a tile
  task automatic run_tiles();
    start_job(576, 128, Large, 1'b0, 3, 3);
    run_job(EndNormal);
    start_job(576, 128, 1'b0, 1'b0, 0, 4);
    run_job(EndNormal);
    start_job(576, 128, Large, 1'b0, 5, 0);
    run_job(EndNormal);
    start_job(448, 128, 1'b0, 1'b0, 3, 1);
    run_job(EndNormal);
    start_job(8184, 72, Large, 1'b0, 125, 0);
    run_job(EndNormal);
    start_job(4864, 128, Large, 1'b0, 66, 2);
    run_job(EndNormal);
    start_job(640, 192, 1'b0, 1'b0, 4, 2);
    run_job(EndAbort);
    start_job(128, 4352, Large, 1'b0, 1, 1);
    run_job(EndNormal);

    $display("%0d outputs checked, %0d reloads (%0d at a range edge), %0d strips transposed",
             checked, reloads, edge_reloads, transposed);
    if (checked == 0 || transposed == 0 || edge_reloads == 0) begin
      errors++;
      $error("a case of the tile plan was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  endtask

  // Reset starts with an edge, so flops are cleared before the first clock
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("tiles")) run_tiles();

    // Edges first: a narrow picture, a one-CTU picture, the 56-row bottom of
    // 1080 lines and a picture wider than the H ring
    start_job(200, 120, 1'b0, 1'b0);
    run_job(EndNormal);
    start_job(8, 8, Large, 1'b0);
    run_job(EndNormal);
    start_job(136, 184, 1'b0, 1'b0);
    run_job(EndNormal);
    start_job(448, 64, Large, 1'b0);
    run_job(EndNormal);

    // Abort, then a reset in mid-traffic with the next job started in the
    // first cycle after it
    random_job(EndAbort, 1'b0);
    random_job(EndNormal, 1'b0);
    random_job(EndReset, 1'b0);
    random_job(EndNormal, 1'b1);
    random_job(EndNormal, 1'b0);

    $display("%0d outputs checked, %0d reloads (%0d at a range edge), %0d strips transposed",
             checked, reloads, edge_reloads, transposed);
    $display("shifts down/right/left by one and two, skipped and evaluated: %p", shifts);
    $display("%0d command spacings checked", cost_checks);
    foreach (shifts[dir, count, eval]) begin
      if (shifts[dir][count][eval] == 0) begin
        errors++;
        $error("no shift of direction %0d by %0d with eval %0d", dir, count + 1, eval);
      end
    end
    if (checked == 0 || transposed == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle >= MaxCycles);
    $fatal(1, "watchdog: still running after %0d cycles", MaxCycles);
  end

endmodule
