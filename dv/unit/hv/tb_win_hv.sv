// Fetch stage and H/V lanes together, against a memory model and a direct
// model of the reads, tokens, marks and arrays
module tb_win_hv #(
    parameter bit Large = 1'b0,
    parameter bit Tile  = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Tile ? TmeCfgTile : Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int Lanes = Cfg.Lanes;
  localparam int Passes = Cfg.SadPasses;
  localparam int SadDim = Cfg.SadDim;
  localparam int RangeX = Cfg.RangeX;
  localparam int RangeY = Cfg.RangeY;
  localparam int Side = RangeX / StripCols;
  localparam int BusBytes = Cfg.AxiDataBits / 8;
  localparam int HalfPeriod = 5;
  localparam longint MaxCycles = 2_000_000;
  localparam int MaxReports = 30;
  localparam int TokenDepth = 2;
  localparam int OutputWait = 100;
  localparam int Reach = Side + 1;
  localparam int RingWait = 20_000;
  localparam int WindowReads = 24;

  localparam logic [31:0] SrcBase = 32'h1000_0000;
  localparam logic [31:0] RefBase0 = 32'h2000_0000;
  localparam logic [31:0] RefBase1 = 32'h3000_0000;
  localparam logic [31:0] QpBase = 32'h4000_0000;
  localparam logic [31:0] FieldBase = 32'h5000_0000;

  typedef logic [TruncBits-1:0] sample_t;

  typedef struct {
    rd_req_t req;
    bit      err;
    longint  due;
    int      sent;
  } burst_t;

  typedef struct {
    cand_tag_t tag;
    int        cx;
    int        cy;
    longint    cycle;
  } expect_t;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  job_t job = '0;
  logic job_start = 1'b0;
  logic abort = 1'b0;
  logic [RdStreams-1:0] req_valid;
  logic [RdStreams-1:0] req_ready = '0;
  rd_req_t [RdStreams-1:0] req;
  logic [RdStreams-1:0] beat_valid = '0;
  rd_beat_t beat = '0;
  logic fetch_valid;
  logic fetch_ready = 1'b0;
  fetch_info_t fetch;
  logic mark_valid;
  mark_t mark;
  logic [Lanes-1:0] hv_valid;
  hv_beat_t hv_beat;
  logic search_done = 1'b0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] src_next_en = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] src_next_y = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] src_en = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] src_x = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] src_y = '0;
  logic src_buffer = 1'b0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] src_gnt;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0][7:0][Cfg.SampleBits-1:0] src_data;
  logic window_done = 1'b0;
  logic idle;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] ref_next_en = '0;
  logic signed [Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] ref_next_x = '0;
  logic signed [Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] ref_next_y = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] ref_en = '0;
  logic signed [Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] ref_x = '0;
  logic signed [Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] ref_y = '0;
  logic [Lanes-1:0][CtuRowBits-1:0] ref_ctu_y = '0;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0] ref_gnt;
  logic [Lanes-1:0][Cfg.FmeRate/64-1:0][15:0][Cfg.SampleBits-1:0] ref_data;

  logic [Lanes-1:0] cmd_valid = '0;
  logic [Lanes-1:0] cmd_ready;
  arr_cmd_t cmd[Lanes];
  logic [Lanes-1:0] sad_valid;
  logic [Lanes-1:0][1:0] sad_pass;
  cand_tag_t sad_tag[Lanes];
  logic [Lanes-1:0][SadDim-1:0][SadDim-1:0][TruncBits-1:0] sad_ref;
  logic [Lanes-1:0][SadDim-1:0][SadDim-1:0][TruncBits-1:0] sad_src;

  tme_win #(
      .Cfg(Cfg)
  ) u_win (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_i            (job),
      .job_start_i      (job_start),
      .abort_i          (abort),
      .rd_req_valid_o   (req_valid),
      .rd_req_ready_i   (req_ready),
      .rd_req_o         (req),
      .rd_beat_valid_i  (beat_valid),
      .rd_beat_i        (beat),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_o          (fetch),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .hv_beat_valid_o  (hv_valid),
      .hv_beat_o        (hv_beat),
      .search_done_i    (search_done),
      .refine_done_i    (window_done),
      .window_done_i    (window_done),
      .fme_next_en_i    (ref_next_en),
      .fme_next_x_i     (ref_next_x),
      .fme_next_y_i     (ref_next_y),
      .fme_ref_en_i     (ref_en),
      .fme_ref_x_i      (ref_x),
      .fme_ref_y_i      (ref_y),
      .fme_ctu_y_i      (ref_ctu_y),
      .fme_ref_gnt_o    (ref_gnt),
      .fme_ref_data_o   (ref_data),
      .fme_src_next_en_i(src_next_en),
      .fme_src_next_y_i (src_next_y),
      .fme_src_en_i     (src_en),
      .fme_src_x_i      (src_x),
      .fme_src_y_i      (src_y),
      .fme_src_buffer_i (src_buffer),
      .fme_src_gnt_o    (src_gnt),
      .fme_src_data_o   (src_data),
      .idle_o           (idle)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    tme_hv #(
        .Cfg (Cfg),
        .Lane(lane)
    ) u_hv (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .job_i       (job),
        .job_start_i (job_start),
        .abort_i     (abort),
        .beat_valid_i(hv_valid[lane]),
        .beat_i      (hv_beat),
        .cmd_valid_i (cmd_valid[lane]),
        .cmd_ready_o (cmd_ready[lane]),
        .cmd_i       (cmd[lane]),
        .sad_valid_o (sad_valid[lane]),
        .sad_pass_o  (sad_pass[lane]),
        .sad_tag_o   (sad_tag[lane]),
        .sad_ref_o   (sad_ref[lane]),
        .sad_src_o   (sad_src[lane])
    );
  end

  always #(HalfPeriod) clk = ~clk;

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Job and pictures
  int width;
  int height;
  bit bit10;
  int refs;
  bit temporal;
  int cols;
  int rows;
  int tile_first;
  int tile_last;
  int tile_cols;
  int ctus;
  bit tile_job;
  int block_cols;
  int block_rows;
  int bps;
  int src_stride;
  int ref_stride[2];
  int qp_stride;
  int field_stride;
  int src_pic[];
  int ref_pic[2][];
  int qp_map[];
  byte field_mem[];
  int error_rate;

  function automatic int clip(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // Tile scan: the k-th CTU of the job and its index in the picture
  function automatic int ctu_x_of(int k);
    return tile_first + k % tile_cols;
  endfunction

  function automatic int ctu_y_of(int k);
    return k / tile_cols;
  endfunction

  function automatic int picture_index(int k);
    return ctu_y_of(k) * cols + ctu_x_of(k);
  endfunction

  function automatic int stride_for(int bytes);
    return ((bytes + 63) / 64) * 64 + 64 * int'($urandom_range(2));
  endfunction

  // Memory: bytes past the row in a pitch are noise the design must ignore. The picture is
  // named by its number (0 for the source, 1 + lane for a reference) rather than passed, since
  // the coverage model copies an array argument on every call.
  function automatic byte picture_byte(int picture, int stride, int offset);
    int y = offset / stride;
    int x = (offset % stride) / bps;
    int sample;
    if (x >= width || y >= height) return byte'(offset * 7 + 3);
    sample = (picture == 0) ? src_pic[y*width+x] : ref_pic[picture-1][y*width+x];
    if (bps == 1) return byte'(sample);
    if (offset % 2 == 0) return byte'(sample);
    return byte'({6'(offset), 2'(sample >> 8)});
  endfunction

  function automatic byte memory_byte(logic [31:0] addr);
    int offset = int'(addr[27:0]);
    case (addr[31:28])
      4'h1: return picture_byte(0, src_stride, offset);
      4'h2: return picture_byte(1, ref_stride[0], offset);
      4'h3: return picture_byte(2, ref_stride[1], offset);
      4'h4: begin
        if (offset / qp_stride < rows && offset % qp_stride < cols) begin
          return byte'(qp_map[(offset/qp_stride)*cols+offset%qp_stride]);
        end
        return byte'(offset);
      end
      default: return (offset < field_mem.size()) ? field_mem[offset] : byte'(offset * 5);
    endcase
  endfunction

  // Expected reads, keyed by stream and address. A row fetched for two CTU
  // rows is expected twice, first for the upper one.
  typedef struct {
    int kind;
    int cx;
    int cy;
    int lane;
    int strip;
    int beats;
  } read_t;

  localparam int KindSource = 0;
  localparam int KindQp = 1;
  localparam int KindField = 2;
  localparam int KindStrip = 3;

  read_t expected_reads[RdStreams][logic [31:0]][$];
  int reads_left;
  int reads_seen;
  bit src_err[];
  bit field_err[];
  bit strip_err[2][][];

  function automatic void expect_read(int stream, logic [31:0] addr, read_t value);
    expected_reads[stream][addr].push_back(value);
    reads_left++;
  endfunction

  function automatic int beats_for(int bytes);
    return (bytes + BusBytes - 1) / BusBytes;
  endfunction

  function automatic void plan_reads();
    foreach (expected_reads[stream]) expected_reads[stream].delete();
    reads_left = 0;
    for (int cy = 0; cy < rows; cy++) begin
      for (int cx = tile_first; cx <= tile_last; cx++) begin
        read_t value;
        int cols_in = min2(64, width - 64 * cx);
        value = '{KindQp, cx, cy, 0, 0, 1};
        expect_read(0, (QpBase + cy * qp_stride + cx) & ~(BusBytes - 1), value);
        for (int y = 64 * cy; y < min2(64 * cy + 64, height); y++) begin
          value = '{KindSource, cx, cy, 0, 0, beats_for(cols_in * bps)};
          expect_read(0, SrcBase + y * src_stride + 64 * cx * bps, value);
        end
        if (temporal) begin
          for (int by = 4 * cy + 1; by <= min2(4 * cy + 3, block_rows - 1); by++) begin
            value = '{KindField, cx, cy, 0, 0, beats_for(16 * min2(4, block_cols - 4 * cx))};
            expect_read(3, FieldBase + by * field_stride + 64 * cx, value);
          end
        end
      end
      // The tile's windows reach Reach strips past its edges, inside the picture
      for (int lane = 0; lane < refs; lane++) begin
        for (
            int strip = max2(0, tile_first - Reach);
            strip <= min2(cols - 1, tile_last + Reach);
            strip++
        ) begin
          int strip_cols = min2(64, width - 64 * strip);
          for (
              int y = max2(0, 64 * cy - RangeY - 3);
              y <= min2(height - 1, 64 * cy + 63 + RangeY + 4);
              y++
          ) begin
            read_t value;
            value = '{KindStrip, 0, cy, lane, strip, beats_for(strip_cols * bps)};
            expect_read(1 + lane,
                        (lane ? RefBase1 : RefBase0) + y * ref_stride[lane] + 64 * strip * bps,
                        value);
          end
        end
      end
    end
  endfunction

  // Read responder: requests are taken at random, answered in order per
  // stream after a random latency, and the streams interleave beat by beat
  burst_t pending[RdStreams][$];
  bit responding = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || !responding) begin
      req_ready  = '0;
      beat_valid = '0;
      foreach (pending[stream]) pending[stream].delete();
    end else begin
      int ready_streams[$];
      int pick;
      ready_streams.delete();
      beat_valid = '0;
      // Requests taken at the coming edge
      for (int stream = 0; stream < RdStreams; stream++) begin
        req_ready[stream] = $urandom_range(3) != 0;
        if (req_valid[stream] && req_ready[stream]) begin
          burst_t burst;
          read_t  value;
          burst.req  = req[stream];
          burst.err  = error_rate != 0 && $urandom_range(error_rate - 1) == 0;
          burst.due  = cycle + $urandom_range(4, 60);
          burst.sent = 0;
          reads_seen++;
          if (!expected_reads[stream].exists(
                  burst.req.addr
              ) || expected_reads[stream][burst.req.addr].size() == 0) begin
            errors++;
            $error("cycle %0d: unexpected read on stream %0d at %h", cycle, stream, burst.req.addr);
          end else begin
            value = expected_reads[stream][burst.req.addr].pop_front();
            reads_left--;
            if (int'(burst.req.beats) != value.beats) begin
              errors++;
              $error("cycle %0d: read at %h of %0d beats, expected %0d", cycle, burst.req.addr,
                     burst.req.beats, value.beats);
            end
            if (burst.err) begin
              case (value.kind)
                KindSource, KindQp: src_err[value.cy*cols+value.cx] = 1'b1;
                KindField: field_err[value.cy*cols+value.cx] = 1'b1;
                default: strip_err[value.lane][value.cy][value.strip] = 1'b1;
              endcase
            end
          end
          pending[stream].push_back(burst);
        end
      end
      // One beat from a stream whose head is due
      for (int stream = 0; stream < RdStreams; stream++) begin
        if (pending[stream].size() != 0 && pending[stream][0].due <= cycle) begin
          ready_streams.push_back(stream);
        end
      end
      if (ready_streams.size() != 0 && $urandom_range(4) != 0) begin
        int stream;
        burst_t burst;
        pick = $urandom_range(ready_streams.size() - 1);
        stream = ready_streams[pick];
        burst = pending[stream][0];
        beat.tag = burst.req.tag;
        beat.beat = 5'(burst.sent);
        beat.last = burst.sent == int'(burst.req.beats) - 1;
        beat.err = burst.err;
        beat.data = '0;
        for (int k = 0; k < BusBytes; k++) begin
          beat.data[8*k+:8] = memory_byte(burst.req.addr + BusBytes * burst.sent + k);
        end
        beat_valid[stream] = 1'b1;
        pending[stream][0].sent++;
        if (beat.last) void'(pending[stream].pop_front());
      end
    end
  end

  // Tokens, marks and releases
  fetch_info_t tokens[$];
  int tokens_seen;
  int marks_seen;
  int searched;
  int windowed;
  bit stopping = 1'b0;

  function automatic bit window_err(int cx, int cy, int reach);
    for (int lane = 0; lane < refs; lane++) begin
      for (int strip = cx - reach; strip <= cx + reach; strip++) begin
        if (strip >= 0 && strip < cols && strip_err[lane][cy][strip]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic temporal_t temporal_entry(int bx, int by);
    temporal_t value = '0;
    if (temporal && bx < block_cols && by < block_rows) begin
      int base = by * field_stride + 16 * bx;
      logic [127:0] entry;
      for (int k = 0; k < 16; k++) entry[8*k+:8] = field_mem[base+k];
      value.mv = entry[63:0];
      value.valid = entry[65:64];
    end
    return value;
  endfunction

  always @(negedge clk) begin
    fetch_ready = !stopping && tokens.size() < TokenDepth && $urandom_range(2) != 0;
    if (rst_n && !stopping) begin
      if (fetch_valid && fetch_ready) begin
        int k;
        int cx;
        int cy;
        fetch_info_t want;
        k = tokens_seen;
        cx = ctu_x_of(k);
        cy = ctu_y_of(k);
        want = '0;
        want.token.ctu_x = CtuColBits'(cx);
        want.token.ctu_y = CtuRowBits'(cy);
        want.token.last_col = cx == tile_last;
        want.token.last_row = cy == rows - 1;
        want.token.src_err = src_err[picture_index(k)];
        want.token.field_err = field_err[picture_index(k)];
        want.token.strip_err = window_err(cx, cy, Side);
        want.qp = src_err[picture_index(k)] ? fetch.qp : 6'(min2(qp_map[picture_index(k)], 51));
        want.temporal[UnitD] = temporal_entry(4 * cx + 2, 4 * cy + 2);
        want.temporal[UnitQ0] = temporal_entry(4 * cx + 1, 4 * cy + 1);
        want.temporal[UnitQ1] = temporal_entry(4 * cx + 3, 4 * cy + 1);
        want.temporal[UnitQ2] = temporal_entry(4 * cx + 1, 4 * cy + 3);
        want.temporal[UnitQ3] = temporal_entry(4 * cx + 3, 4 * cy + 3);
        if (field_err[picture_index(k)]) want.temporal = fetch.temporal;
        for (int unit = 0; unit < NumUnits; unit++) begin
          for (int list = 0; list < 2; list++) begin
            if (!want.temporal[unit].valid[list]) begin
              want.temporal[unit].mv[list] = fetch.temporal[unit].mv[list];
            end
          end
        end
        if (fetch !== want) begin
          errors++;
          $error("cycle %0d: token %p, expected %p", cycle, fetch, want);
        end
        if (marks_seen != k) begin
          errors++;
          $error("cycle %0d: token of CTU %0d after %0d marks", cycle, k, marks_seen);
        end
        tokens.push_back(fetch);
        tokens_seen++;
      end
      if (mark_valid) begin
        int k;
        int cx;
        int cy;
        mark_t want;
        k = marks_seen;
        cx = ctu_x_of(k);
        cy = ctu_y_of(k);
        want.ctu_x = CtuColBits'(cx);
        want.ctu_y = CtuRowBits'(cy);
        want.src_err = src_err[picture_index(k)];
        want.field_err = field_err[picture_index(k)];
        want.strip_err = window_err(cx, cy, Side + 1);
        want.marked = want.src_err || want.field_err || want.strip_err;
        if (mark !== want) begin
          errors++;
          $error("cycle %0d: mark %p, expected %p", cycle, mark, want);
        end
        if (tokens_seen != k + 1) begin
          errors++;
          $error("cycle %0d: mark of CTU %0d after %0d tokens", cycle, k, tokens_seen);
        end
        marks_seen++;
      end
    end
    if (rst_n && !stopping && mark_valid === 1'bx) begin
      errors++;
      $error("cycle %0d: mark_valid_o unknown", cycle);
    end
  end

  // Search of every lane as the sequencer runs it
  expect_t expected[Lanes][$];
  int next_pass[Lanes];
  int checked = 0;
  bit lane_done[Lanes];

  task automatic send_cmd(int lane, arr_cmd_t value);
    @(negedge clk);
    cmd_valid[lane] = 1'b1;
    cmd[lane] = value;
    while ((!cmd_ready[lane] || !rst_n) && !stopping) @(negedge clk);
    if (!stopping && value.op != ArrTranspose && value.op != ArrRelease && value.eval) begin
      expect_t entry;
      entry.tag = value.tag;
      entry.cx = int'(value.ctu_x);
      entry.cy = int'(value.ctu_y);
      entry.cycle = cycle;
      expected[lane].push_back(entry);
    end
    @(posedge clk);
    #1 cmd_valid[lane] = 1'b0;
  endtask

  task automatic search_lane(int lane, int cx, int cy);
    arr_cmd_t value = '0;
    value.ctu_x = CtuColBits'(cx);
    value.ctu_y = CtuRowBits'(cy);
    value.op = ArrTranspose;
    send_cmd(lane, value);
    for (int pass = 0; pass < 2 && !stopping; pass++) begin
      unit_e unit = unit_e'($urandom_range(4));
      int step = (unit == UnitD) ? 2 : 1;
      int mx = $urandom_range(2) == 0 ? -RangeX : int'($urandom_range(2 * RangeX - 1)) - RangeX;
      int my = $urandom_range(2) == 0 ? RangeY - 1 : int'($urandom_range(2 * RangeY - 1)) - RangeY;
      value.op = ArrReload;
      value.eval = 1'b1;
      value.tag.unit = unit;
      value.tag.mv.x = 12'(mx);
      value.tag.mv.y = 12'(my);
      send_cmd(lane, value);
      for (int move = 0; move < 12 && !stopping; move++) begin
        value.op  = ArrShift;
        value.two = 1'($urandom);
        if (my + step * (value.two + 1) <= RangeY - 1 && $urandom_range(2) == 0) begin
          value.dir = DirDown;
          my += step * (value.two + 1);
        end else if (mx + step * (value.two + 1) <= RangeX - 1) begin
          value.dir = DirRight;
          mx += step * (value.two + 1);
        end else if (mx - step * (value.two + 1) >= -RangeX) begin
          value.dir = DirLeft;
          mx -= step * (value.two + 1);
        end else begin
          break;
        end
        value.eval = 1'b1;
        value.tag.mv.x = 12'(mx);
        value.tag.mv.y = 12'(my);
        send_cmd(lane, value);
      end
    end
    value = '0;
    value.ctu_x = CtuColBits'(cx);
    value.ctu_y = CtuRowBits'(cy);
    value.op = ArrRelease;
    send_cmd(lane, value);
    repeat (8) @(negedge clk);
  endtask

  task automatic search_all();
    for (int k = 0; k < ctus && !stopping; k++) begin
      while (tokens.size() == 0 && !stopping) @(negedge clk);
      if (stopping) break;
      fork
        begin
          for (int lane = 0; lane < Lanes; lane++) begin
            automatic int index = lane;
            fork
              if (index < refs) search_lane(index, ctu_x_of(k), ctu_y_of(k));
            join_none
          end
          wait fork;
        end
      join
      if (stopping) break;
      void'(tokens.pop_front());
      @(negedge clk);
      search_done = 1'b1;
      @(negedge clk);
      search_done = 1'b0;
      searched = k + 1;
    end
  endtask

  // Full-precision source of a CTU as refinement reads it, through the port of lane 0 slot 0.
  // Columns past the picture take its last column and rows below it its last row. Where there is
  // more than one reader, the last one reads random rows beside it, and is refused exactly when
  // its row falls in the bank of the first reader's row.
  localparam int SrcReaders = Lanes * (Cfg.FmeRate / 64);
  localparam int SrcBanks = 2 ** $clog2(SrcReaders);
  localparam int OtherLane = Lanes - 1;
  localparam int OtherSlot = Cfg.FmeRate / 64 - 1;
  localparam int SourceReads = 64 * 8;
  int source_checked = 0;
  int other_granted = 0;
  int other_refused = 0;

  function automatic bit source_ok(int k, int reader_lane, int reader_slot, int x, int y);
    int cx;
    int cy;
    cx = ctu_x_of(k);
    cy = ctu_y_of(k);
    for (int sample = 0; sample < 8; sample ++) begin
      int column;
      logic [Cfg.SampleBits-1:0] want;
      column = min2(64 * cx + min2(x + sample, 63), width - 1);
      want   = Cfg.SampleBits'(src_pic[min2(64*cy+y, height-1)*width+column]);
      if (src_data[reader_lane][reader_slot][sample] !== want) begin
        if (errors < MaxReports) begin
          $error(
              "cycle %0d: CTU %0d source (%0d, %0d) sample %0d of reader %0d.%0d: expected %0h seen %0h",
              cycle, k, x, y, sample, reader_lane, reader_slot, want,
              src_data[reader_lane][reader_slot][sample]);
        end
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_source(int k);
    int other_y  [SourceReads+1];
    bit other_on;
    other_on = SrcReaders > 1;
    foreach (other_y[i]) other_y[i] = $urandom_range(63);
    src_buffer = 1'(k);
    src_next_en[0][0] = 1'b1;
    src_next_y[0][0] = '0;
    if (other_on) begin
      src_next_en[OtherLane][OtherSlot] = 1'b1;
      src_next_y[OtherLane][OtherSlot]  = 6'(other_y[0]);
    end
    @(negedge clk);
    for (int index = 0; index < SourceReads; index++) begin
      int y;
      int x;
      bit other_want;
      bit other_gnt;
      y = index / 8;
      x = 8 * (index % 8) + ((index % 8 == 7) ? 4 : 0);
      src_en[0][0] = 1'b1;
      src_x[0][0] = 6'(x);
      src_y[0][0] = 6'(y);
      src_next_en[0][0] = index + 1 < SourceReads;
      src_next_y[0][0] = 6'((index + 1) / 8);
      other_want = 1'b0;
      if (other_on) begin
        src_en[OtherLane][OtherSlot] = 1'b1;
        src_x[OtherLane][OtherSlot] = 6'(63 - x);
        src_y[OtherLane][OtherSlot] = 6'(other_y[index]);
        src_next_en[OtherLane][OtherSlot] = index + 1 < SourceReads;
        src_next_y[OtherLane][OtherSlot] = 6'(other_y[index+1]);
        other_want = other_y[index] % SrcBanks != y % SrcBanks;
      end
      #1;
      if (src_gnt[0][0] !== 1'b1) begin
        errors++;
        $error("cycle %0d: source read of CTU %0d not granted", cycle, k);
      end
      other_gnt = other_on && src_gnt[OtherLane][OtherSlot] === 1'b1;
      if (other_on && src_gnt[OtherLane][OtherSlot] !== other_want) begin
        errors++;
        $error("cycle %0d: source read of row %0d beside row %0d: grant %b, expected %b", cycle,
               other_y[index], y, src_gnt[OtherLane][OtherSlot], other_want);
      end
      @(negedge clk);
      if (!source_ok(k, 0, 0, x, y)) errors++;
      if (other_gnt) begin
        other_granted++;
        if (!source_ok(k, OtherLane, OtherSlot, 63 - x, other_y[index])) errors++;
      end else if (other_on) begin
        other_refused++;
      end
      source_checked++;
      src_en[0][0] = 1'b0;
      src_en[OtherLane][OtherSlot] = 1'b0;
    end
  endtask

  // Reference reads of refinement through slot 0 of each lane, after the CTU's mark: rows of the
  // outer strips of its refinement window and of its centre. Positions past a picture edge read
  // the edge sample.
  int window_checked = 0;
  int outer_reads = 0;

  task automatic check_window(int k);
    int cx;
    int cy;
    int top;
    int low;
    int high;
    int reads_x[WindowReads];
    int reads_y[WindowReads];
    cx   = ctu_x_of(k);
    cy   = ctu_y_of(k);
    top  = 64 * cy - RangeY - FmeMarginLeft;
    low  = max2(0, top);
    high = min2(height - 1, 64 * cy + 63 + RangeY + FmeMarginRight);
    for (int index = 0; index < WindowReads; index++) begin
      int strip;
      case (index % 3)
        0: strip = cx - Reach;
        1: strip = cx + Reach;
        default: strip = cx;
      endcase
      reads_x[index] = 64 * strip + int'($urandom_range(48));
      if (index % 3 == 0 && strip < 0) reads_x[index] = -int'($urandom_range(20));
      if (reads_x[index] > 8191 - 15) reads_x[index] = 8191 - 15;
      reads_y[index] = low + int'($urandom_range(high - low));
      if (index % 3 != 2 && strip >= 0 && strip < cols) outer_reads++;
    end
    // The CTU row is registered in the read path, so it is set two cycles ahead of the reads
    for (int lane = 0; lane < refs; lane++) ref_ctu_y[lane] = CtuRowBits'(cy);
    repeat (2) @(negedge clk);
    for (int lane = 0; lane < refs; lane++) begin
      ref_next_en[lane][0] = 1'b1;
      ref_next_x[lane][0]  = 14'(reads_x[0]);
      ref_next_y[lane][0]  = 14'(reads_y[0]);
      @(negedge clk);
      for (int index = 0; index < WindowReads; index++) begin
        ref_en[lane][0] = 1'b1;
        ref_x[lane][0] = 14'(reads_x[index]);
        ref_y[lane][0] = 14'(reads_y[index]);
        ref_next_en[lane][0] = index + 1 < WindowReads;
        if (index + 1 < WindowReads) begin
          ref_next_x[lane][0] = 14'(reads_x[index+1]);
          ref_next_y[lane][0] = 14'(reads_y[index+1]);
        end
        #1;
        if (ref_gnt[lane][0] !== 1'b1) begin
          errors++;
          $error("cycle %0d: reference read (%0d,%0d) of CTU (%0d,%0d) lane %0d not granted",
                 cycle, reads_x[index], reads_y[index], cx, cy, lane);
        end
        @(negedge clk);
        ref_en[lane][0] = 1'b0;
        for (int sample = 0; sample < 16; sample ++) begin
          logic [Cfg.SampleBits-1:0] want;
          want = Cfg.SampleBits
              '(ref_pic[lane][reads_y[index]*width+clip(reads_x[index]+sample, 0, width-1)]);
          if (ref_data[lane][0][sample] !== want) begin
            errors++;
            if (errors < MaxReports) begin
              $error(
                  "cycle %0d: CTU (%0d,%0d) lane %0d reference (%0d,%0d) sample %0d: %0h, expected %0h",
                  cycle, cx, cy, lane, reads_x[index], reads_y[index], sample,
                  ref_data[lane][0][sample], want);
            end
            break;
          end
        end
        window_checked++;
      end
      ref_next_en[lane][0] = 1'b0;
    end
  endtask

  // At a tile-row change the last CTU of the row keeps its refinement window until the token of
  // the next row's first CTU is offered or RingWait cycles pass. The next row's first fetch must
  // wait exactly when the full-precision ring cannot hold both windows, counted here from the
  // strips inside the picture.
  int ring_waits = 0;
  int ring_passes = 0;

  function automatic int strips_inside(int first, int last);
    return max2(0, min2(cols - 1, last) - max2(0, first) + 1);
  endfunction

  task automatic hold_row_end(int k);
    int held;
    int landing;
    bit wait_expected;
    longint start;
    held = strips_inside(tile_last - Reach, tile_last + Reach);
    landing = strips_inside(tile_first - Reach,
                            tile_first == tile_last ? tile_first + Reach : tile_first + Side);
    wait_expected = held + landing > Cfg.FullSlots;
    start = cycle;
    while (tokens_seen <= k + 1 && cycle < start + RingWait && !stopping) @(negedge clk);
    if (stopping) return;
    if ((tokens_seen <= k + 1) != wait_expected) begin
      errors++;
      $error("cycle %0d: row change after CTU %0d with %0d + %0d strips in %0d slots: %s", cycle,
             k, held, landing, Cfg.FullSlots,
             wait_expected ? "the next token came without a wait" : "the next token waited");
    end
    if (wait_expected) ring_waits++;
    else ring_passes++;
  endtask

  // The output stage releases a window once the CTU is searched and marked
  task automatic release_all();
    for (int k = 0; k < ctus && !stopping; k++) begin
      while ((searched <= k || marks_seen <= k) && !stopping) @(negedge clk);
      if (stopping) break;
      if (!src_err[picture_index(k)]) check_source(k);
      if (tile_job && !window_err(ctu_x_of(k), ctu_y_of(k), Reach)) check_window(k);
      if (tile_job && ctu_x_of(k) == tile_last && ctu_y_of(k) < rows - 1) hold_row_end(k);
      repeat ($urandom_range(40)) @(negedge clk);
      window_done = 1'b1;
      @(negedge clk);
      window_done = 1'b0;
      windowed = k + 1;
    end
  endtask

  // Array checker, one per lane
  function automatic sample_t truncate(int value);
    return sample_t'(bit10 ? value >> 5 : value >> 3);
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    always @(negedge clk) begin
      if (!rst_n || stopping) begin
        expected[lane].delete();
        next_pass[lane] = 0;
      end else if (sad_valid[lane] === 1'b1) begin
        if (expected[lane].size() == 0) begin
          errors++;
          $error("cycle %0d: lane %0d output without a command", cycle, lane);
        end else begin
          expect_t entry;
          int bad;
          int qx;
          int qy;
          entry = expected[lane][0];
          bad = 0;
          qx = (entry.tag.unit == UnitQ1 || entry.tag.unit == UnitQ3) ? 32 : 0;
          qy = (entry.tag.unit == UnitQ2 || entry.tag.unit == UnitQ3) ? 32 : 0;
          for (int row = 0; row < SadDim; row++) begin
            for (int col = 0; col < SadDim; col++) begin
              int r;
              int c;
              int x;
              int y;
              int sx;
              int sy;
              r = (next_pass[lane] / 2) * SadDim + row;
              c = (next_pass[lane] % 2) * SadDim + col;
              if (entry.tag.unit == UnitD) begin
                sx = 64 * entry.cx + 2 * c;
                sy = 64 * entry.cy + 2 * r;
              end else begin
                sx = 64 * entry.cx + qx + c;
                sy = 64 * entry.cy + qy + r;
              end
              x = clip(sx + int'(entry.tag.mv.x), 0, width - 1);
              y = clip(sy + int'(entry.tag.mv.y), 0, height - 1);
              if (sad_ref[lane][row][col] !== truncate(ref_pic[lane][y*width+x])) bad++;
              x = clip(sx, 0, width - 1);
              y = clip(sy, 0, height - 1);
              if (sad_src[lane][row][col] !== truncate(src_pic[y*width+x])) bad++;
            end
          end
          if (bad != 0 || sad_tag[lane] !== entry.tag || sad_pass[lane] !== 2'(next_pass[lane])) begin
            errors++;
            if (errors < MaxReports) begin
              $error(
                  "cycle %0d: lane %0d CTU (%0d,%0d) unit %0d mv (%0d,%0d) pass %0d: %0d samples wrong",
                  cycle, lane, entry.cx, entry.cy, entry.tag.unit, entry.tag.mv.x, entry.tag.mv.y,
                  next_pass[lane], bad);
            end
          end
          checked++;
          next_pass[lane]++;
          if (next_pass[lane] == Passes) begin
            next_pass[lane] = 0;
            void'(expected[lane].pop_front());
          end
        end
      end else if (expected[lane].size() != 0 && cycle > expected[lane][0].cycle + OutputWait) begin
        errors++;
        $error("cycle %0d: lane %0d has no output for the command of cycle %0d", cycle, lane,
               expected[lane][0].cycle);
        void'(expected[lane].pop_front());
      end
    end
  end

  // Jobs
  task automatic start_job(int new_width, int new_height, bit new_bit10, int new_refs,
                           bit new_temporal, int new_error_rate, int first = 0, int count = 0);
    width = new_width;
    height = new_height;
    bit10 = new_bit10;
    bps = bit10 ? 2 : 1;
    refs = new_refs;
    temporal = new_temporal;
    error_rate = new_error_rate;
    cols = (width + 63) / 64;
    rows = (height + 63) / 64;
    tile_first = first;
    tile_cols = (count == 0) ? cols - first : count;
    tile_last = tile_first + tile_cols - 1;
    ctus = tile_cols * rows;
    tile_job = first != 0 || count != 0;
    block_cols = (width + 15) / 16;
    block_rows = (height + 15) / 16;
    src_stride = stride_for(width * bps);
    ref_stride[0] = stride_for(width * bps);
    ref_stride[1] = stride_for(width * bps);
    qp_stride = stride_for(cols);
    field_stride = stride_for(16 * block_cols);
    src_pic = new[width * height];
    foreach (src_pic[i]) src_pic[i] = int'($urandom_range(bit10 ? 1023 : 255));
    for (int lane = 0; lane < 2; lane++) begin
      ref_pic[lane] = new[width * height];
      foreach (ref_pic[lane, i]) ref_pic[lane][i] = int'($urandom_range(bit10 ? 1023 : 255));
    end
    qp_map = new[cols * rows];
    foreach (qp_map[i]) qp_map[i] = int'($urandom_range(63));
    field_mem = new[field_stride * block_rows];
    foreach (field_mem[i]) field_mem[i] = byte'($urandom);
    src_err   = new[cols * rows];
    field_err = new[cols * rows];
    for (int lane = 0; lane < 2; lane++) begin
      strip_err[lane] = new[rows];
      foreach (strip_err[lane, cy]) strip_err[lane][cy] = new[cols];
    end
    plan_reads();
    job = '0;
    job.width = WidthBits'(width);
    job.height = HeightBits'(height);
    job.bit10 = bit10;
    job.num_refs = 2'(refs);
    job.temporal = temporal;
    job.src_base = SrcBase;
    job.src_stride = 32'(src_stride);
    job.ref_base[0] = RefBase0;
    job.ref_stride[0] = 32'(ref_stride[0]);
    job.ref_base[1] = RefBase1;
    job.ref_stride[1] = 32'(ref_stride[1]);
    job.qp_base = QpBase;
    job.qp_stride = 32'(qp_stride);
    job.fin_base = FieldBase;
    job.fin_stride = 32'(field_stride);
    job.ctu_cols = CtuColCountBits'(cols);
    job.ctu_rows = CtuRowCountBits'(rows);
    job.block_cols = BlockColCountBits'(block_cols);
    job.block_rows = BlockRowCountBits'(block_rows);
    job.tile_first_col = CtuColBits'(first);
    job.tile_col_count = 8'(count);
    job.tile_cols = CtuColCountBits'(tile_cols);
    job.tile_last_col = CtuColBits'(tile_last);
    job.tile_ctus = CtuCountBits'(ctus);
    tokens.delete();
    tokens_seen = 0;
    marks_seen = 0;
    searched = 0;
    windowed = 0;
    reads_seen = 0;
    stopping = 1'b0;
    responding = 1'b1;
    $display("job %0dx%0d, %0d bits, %0d references, temporal %0d, error rate %0d, tile %0d to %0d",
             width, height, bit10 ? 10 : 8, refs, temporal, error_rate, tile_first, tile_last);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic run_job(bit stop_early);
    int stop_at = $urandom_range(ctus - 1);
    fork
      search_all();
      release_all();
      if (stop_early) begin
        while (searched < stop_at) @(negedge clk);
        repeat ($urandom_range(20, 800)) @(negedge clk);
        // The sequencers drop their commands as they see the abort
        abort = 1'b1;
        stopping = 1'b1;
        cmd_valid = '0;
        @(negedge clk);
        abort = 1'b0;
        responding = 1'b0;
      end
    join
    if (!stop_early) begin
      repeat (OutputWait) @(negedge clk);
      if (marks_seen != ctus || tokens_seen != ctus || windowed != ctus) begin
        errors++;
        $error("job ended with %0d tokens, %0d marks, %0d releases of %0d CTUs", tokens_seen,
               marks_seen, windowed, ctus);
      end
      if (reads_left != 0) begin
        errors++;
        $error("%0d expected reads never issued", reads_left);
      end
      if (idle !== 1'b1) begin
        errors++;
        $error("fetch not idle at the end of the job");
      end
    end else begin
      repeat (4) @(negedge clk);
      if (idle !== 1'b1 || req_valid !== '0) begin
        errors++;
        $error("fetch still busy after the abort");
      end
      repeat (200) begin
        @(negedge clk);
        if (req_valid !== '0 || fetch_valid !== 1'b0 || mark_valid !== 1'b0) begin
          errors++;
          $error("cycle %0d: fetch active after the abort", cycle);
          break;
        end
      end
    end
    responding = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  function automatic int random_size(int low, int high);
    return 8 * int'($urandom_range(low / 8, high / 8));
  endfunction

  task automatic random_job(bit stop_early, int error_rate_value);
    int new_width;
    int new_height;
    do begin
      new_width  = random_size(8, 512);
      new_height = random_size(8, 320);
    end while (((new_width + 63) / 64) * ((new_height + 63) / 64) > 16);
    start_job(new_width, new_height, Large ? 1'($urandom) : 1'b0, Large ? int'($urandom_range(1, 2
              )) : 1, 1'($urandom), error_rate_value);
    run_job(stop_early);
  endtask

  int jobs = 6;

  // Tiles at the left, in the middle and at the right of a picture, tiles of one column, tiles
  // past CTU column 64 and at the right edge of a picture 8184 wide, and a picture of 68 CTU rows.
  // The tile build's rings take the row change of the tiles at a picture edge without a wait.
  task automatic run_tiles();
    start_job(576, 136, Large, Lanes, 1'b1, 0, 0, 4);
    run_job(1'b0);
    start_job(640, 128, 1'b0, Lanes, 1'b0, 0, 3, 3);
    run_job(1'b0);
    start_job(576, 128, Large, Lanes, 1'b1, 0, 5, 0);
    run_job(1'b0);
    start_job(448, 128, 1'b0, 1, 1'b0, 0, 3, 1);
    run_job(1'b0);
    start_job(448, 128, Large, Lanes, 1'b0, 0, 0, 1);
    run_job(1'b0);
    start_job(4864, 128, Large, Lanes, 1'b1, 0, 66, 2);
    run_job(1'b0);
    start_job(8184, 72, Large, 1, 1'b0, 0, 125, 0);
    run_job(1'b0);
    start_job(640, 200, Large, Lanes, 1'b1, 40, 2, 4);
    run_job(1'b0);
    start_job(640, 192, 1'b0, Lanes, 1'b1, 0, 6, 0);
    run_job(1'b1);
    start_job(128, 4352, 1'b0, 1, 1'b1, 0, 1, 1);
    run_job(1'b0);

    $display("%0d array outputs, %0d source reads and %0d reference reads checked", checked,
             source_checked, window_checked);
    $display("%0d reads of outer strips, %0d row changes with a ring wait and %0d without",
             outer_reads, ring_waits, ring_passes);
    if (checked == 0 || source_checked == 0 || window_checked == 0 || outer_reads == 0 ||
        ring_waits == 0 || (Tile && ring_passes == 0)) begin
      errors++;
      $error("a case of the tile plan was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  endtask

  initial begin
    void'($value$plusargs("jobs=%d", jobs));
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("tiles")) run_tiles();

    // Edges first: one CTU, a narrow tall picture with the 56-row bottom of
    // 1080 lines, and a row wider than every ring
    start_job(8, 8, 1'b0, 1, 1'b1, 0);
    run_job(1'b0);
    start_job(72, 184, Large, Lanes, 1'b1, 0);
    run_job(1'b0);
    start_job(576, 72, 1'b0, Lanes, 1'b0, 0);
    run_job(1'b0);
    start_job(200, 136, Large, Lanes, 1'b1, 40);
    run_job(1'b0);

    random_job(1'b1, 0);
    for (int job_index = 0; job_index < jobs; job_index++) begin
      random_job(1'b0, job_index % 2 == 0 ? 0 : 60);
    end

    $display("%0d array outputs checked", checked);
    $display("%0d source reads checked", source_checked);
    if (checked == 0 || source_checked == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if (SrcReaders > 1) begin
      $display("second source reader granted %0d, refused %0d", other_granted, other_refused);
      if (other_granted == 0 || other_refused == 0) begin
        errors++;
        $error("the second source reader was not both granted and refused");
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    wait (cycle >= MaxCycles);
    $fatal(1, "watchdog: still running after %0d cycles", MaxCycles);
  end

endmodule
