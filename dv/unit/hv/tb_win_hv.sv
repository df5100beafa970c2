// Fetch stage and H/V lanes together, against a memory model and a direct
// model of the reads, tokens, marks and arrays
module tb_win_hv #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;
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
      .fme_next_en_i    ('0),
      .fme_next_x_i     ('0),
      .fme_next_y_i     ('0),
      .fme_ref_en_i     ('0),
      .fme_ref_x_i      ('0),
      .fme_ref_y_i      ('0),
      .fme_ctu_y_i      ('0),
      .fme_ref_gnt_o    (),
      .fme_ref_data_o   (),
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

  function automatic int stride_for(int bytes);
    return ((bytes + 63) / 64) * 64 + 64 * int'($urandom_range(2));
  endfunction

  // Memory: bytes past the row in a pitch are noise the design must ignore
  function automatic byte picture_byte(int pic[], int stride, int offset);
    int y = offset / stride;
    int x = (offset % stride) / bps;
    if (x >= width || y >= height) return byte'(offset * 7 + 3);
    if (bps == 1) return byte'(pic[y*width+x]);
    if (offset % 2 == 0) return byte'(pic[y*width+x]);
    return byte'({6'(offset), 2'(pic[y*width+x] >> 8)});
  endfunction

  function automatic byte memory_byte(logic [31:0] addr);
    int offset = int'(addr[27:0]);
    case (addr[31:28])
      4'h1: return picture_byte(src_pic, src_stride, offset);
      4'h2: return picture_byte(ref_pic[0], ref_stride[0], offset);
      4'h3: return picture_byte(ref_pic[1], ref_stride[1], offset);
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
      for (int cx = 0; cx < cols; cx++) begin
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
      for (int lane = 0; lane < refs; lane++) begin
        for (int strip = 0; strip < cols; strip++) begin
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
        cx = k % cols;
        cy = k / cols;
        want = '0;
        want.token.ctu_x = 6'(cx);
        want.token.ctu_y = 6'(cy);
        want.token.last_col = cx == cols - 1;
        want.token.last_row = cy == rows - 1;
        want.token.src_err = src_err[k];
        want.token.field_err = field_err[k];
        want.token.strip_err = window_err(cx, cy, Side);
        want.qp = src_err[k] ? fetch.qp : 6'(min2(qp_map[k], 51));
        want.temporal[UnitD] = temporal_entry(4 * cx + 2, 4 * cy + 2);
        want.temporal[UnitQ0] = temporal_entry(4 * cx + 1, 4 * cy + 1);
        want.temporal[UnitQ1] = temporal_entry(4 * cx + 3, 4 * cy + 1);
        want.temporal[UnitQ2] = temporal_entry(4 * cx + 1, 4 * cy + 3);
        want.temporal[UnitQ3] = temporal_entry(4 * cx + 3, 4 * cy + 3);
        if (field_err[k]) want.temporal = fetch.temporal;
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
        cx = k % cols;
        cy = k / cols;
        want.ctu_x = 6'(cx);
        want.ctu_y = 6'(cy);
        want.src_err = src_err[k];
        want.field_err = field_err[k];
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
    value.ctu_x = 6'(cx);
    value.ctu_y = 6'(cy);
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
    value.ctu_x = 6'(cx);
    value.ctu_y = 6'(cy);
    value.op = ArrRelease;
    send_cmd(lane, value);
    repeat (8) @(negedge clk);
  endtask

  task automatic search_all();
    for (int k = 0; k < cols * rows && !stopping; k++) begin
      while (tokens.size() == 0 && !stopping) @(negedge clk);
      if (stopping) break;
      fork
        begin
          for (int lane = 0; lane < Lanes; lane++) begin
            automatic int index = lane;
            fork
              if (index < refs) search_lane(index, k % cols, k / cols);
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
    cx = k % cols;
    cy = k / cols;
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

  // The output stage releases a window once the CTU is searched and marked
  task automatic release_all();
    for (int k = 0; k < cols * rows && !stopping; k++) begin
      while ((searched <= k || marks_seen <= k) && !stopping) @(negedge clk);
      if (stopping) break;
      if (!src_err[k]) check_source(k);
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
                           bit new_temporal, int new_error_rate);
    width = new_width;
    height = new_height;
    bit10 = new_bit10;
    bps = bit10 ? 2 : 1;
    refs = new_refs;
    temporal = new_temporal;
    error_rate = new_error_rate;
    cols = (width + 63) / 64;
    rows = (height + 63) / 64;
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
    job.width = 13'(width);
    job.height = 13'(height);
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
    job.ctu_cols = 7'(cols);
    job.ctu_rows = 6'(rows);
    job.block_cols = 9'(block_cols);
    job.block_rows = 8'(block_rows);
    tokens.delete();
    tokens_seen = 0;
    marks_seen = 0;
    searched = 0;
    windowed = 0;
    reads_seen = 0;
    stopping = 1'b0;
    responding = 1'b1;
    $display("job %0dx%0d, %0d bits, %0d references, temporal %0d, error rate %0d", width, height,
             bit10 ? 10 : 8, refs, temporal, error_rate);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic run_job(bit stop_early);
    int stop_at = $urandom_range(cols * rows - 1);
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
      if (marks_seen != cols * rows || tokens_seen != cols * rows || windowed != cols * rows) begin
        errors++;
        $error("job ended with %0d tokens, %0d marks, %0d releases of %0d CTUs", tokens_seen,
               marks_seen, windowed, cols * rows);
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

  initial begin
    void'($value$plusargs("jobs=%d", jobs));
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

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
