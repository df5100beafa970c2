// Unit testbench of tme_fme, checked against the reference model's refinement
module tb_fme #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;
  import tme_fme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int Slots = Cfg.FmeRate / 64;
  localparam int Bits = Cfg.SampleBits;
  localparam int PusLane = Cfg.PusPerLane;
  localparam int SrcBase = 'h1000;
  localparam int MemBytes = 'h20_0000;
  localparam int TimeoutCycles = 400_000;

  import "DPI-C" function void tb_mem_init(input int unsigned bytes);
  import "DPI-C" function void tb_mem_write8(
    input int unsigned addr,
    input int unsigned value
  );
  import "DPI-C" function void tb_fme_setup(
    input int build_large,
    input int width,
    input int height,
    input int bit10,
    input int range_x,
    input int range_y,
    input int amp,
    input int metric,
    input int clip
  );
  import "DPI-C" function void tb_fme_planes(
    input int unsigned src_base,
    input int unsigned ref_base,
    input int unsigned stride
  );
  import "DPI-C" function void tb_fme_entry(
    input int p,
    input int mv_x,
    input int mv_y,
    input int sad,
    input int cost
  );
  import "DPI-C" function void tb_fme_mvp(
    input int unit,
    input int x,
    input int y
  );
  import "DPI-C" function void tb_fme_refine(
    input int cx,
    input int cy,
    input int lambda
  );
  import "DPI-C" function void tb_fme_bi_ctu(
    input int cx,
    input int cy
  );
  import "DPI-C" function int tb_fme_bi_block(
    input int b,
    input int field
  );
  import "DPI-C" function int tb_fme_result(
    input int p,
    input int field
  );

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  job_t job;
  logic job_start;
  logic abort;
  logic tok_valid;
  logic tok_ready;
  ctu_token_t tok;
  search_info_t info;
  logic mark_valid;
  mark_t mark;
  logic [PuIndexBits-1:0] up_addr;
  pu_result_t up_res;
  logic up_release;
  logic [Slots-1:0] ref_next_en;
  logic signed [Slots-1:0][13:0] ref_next_x;
  logic signed [Slots-1:0][13:0] ref_next_y;
  logic [Slots-1:0] src_next_en;
  logic [Slots-1:0][5:0] src_next_y;
  logic [Slots-1:0] ref_rd_en;
  logic [Slots-1:0] ref_rd_gnt;
  logic [Slots-1:0] src_rd_gnt;
  bit stall;
  logic signed [Slots-1:0][13:0] ref_rd_x;
  logic signed [Slots-1:0][13:0] ref_rd_y;
  logic [Slots-1:0][PatchSide-1:0][Bits-1:0] ref_rd_data;
  logic [Slots-1:0] src_rd_en;
  logic [Slots-1:0][5:0] src_rd_x;
  logic [Slots-1:0][5:0] src_rd_y;
  logic [Slots-1:0][BlockSide-1:0][Bits-1:0] src_rd_data;
  logic out_valid;
  logic out_ready;
  ctu_token_t out_tok;
  search_info_t out_info;
  logic [PuIndexBits-1:0] res_addr;
  pu_result_t res;
  logic res_release;
  logic idle;
  logic bi_valid;
  logic bi_ready;
  bi_block_t [Slots-1:0] bi;
  logic [LambdaBits-1:0] bi_lambda;
  logic [CtuRowBits-1:0] fme_ctu_y;
  logic src_buffer;

  tme_fme #(
      .Cfg (Cfg),
      .Lane(0)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .job_start_i  (job_start),
      .abort_i      (abort),
      .tok_valid_i  (tok_valid),
      .tok_ready_o  (tok_ready),
      .tok_i        (tok),
      .info_i       (info),
      .mark_valid_i (mark_valid),
      .mark_i       (mark),
      .up_addr_o    (up_addr),
      .up_res_i     (up_res),
      .up_release_o (up_release),
      .ref_next_en_o(ref_next_en),
      .ref_next_x_o (ref_next_x),
      .ref_next_y_o (ref_next_y),
      .ref_rd_en_o  (ref_rd_en),
      .ref_rd_gnt_i (ref_rd_gnt),
      .ref_rd_x_o   (ref_rd_x),
      .ref_rd_y_o   (ref_rd_y),
      .ref_rd_data_i(ref_rd_data),
      .src_next_en_o(src_next_en),
      .src_next_y_o (src_next_y),
      .src_rd_en_o  (src_rd_en),
      .src_rd_gnt_i (src_rd_gnt),
      .src_rd_x_o   (src_rd_x),
      .src_rd_y_o   (src_rd_y),
      .src_rd_data_i(src_rd_data),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_tok_o    (out_tok),
      .out_info_o   (out_info),
      .res_addr_i   (res_addr),
      .res_o        (res),
      .res_release_i(res_release),
      .bi_valid_o   (bi_valid),
      .bi_ready_i   (bi_ready),
      .bi_o         (bi),
      .bi_lambda_o  (bi_lambda),
      .ctu_y_o      (fme_ctu_y),
      .src_buffer_o (src_buffer),
      .idle_o       (idle)
  );

  always #1 clk = !clk;

  // Pictures, 200x136 unless a scenario asks for another size
  int Width = 200;
  int Height = 136;
  int Stride = 512;
  int RefBase = 'h100000;
  int unsigned src_pic[];
  int unsigned ref_pic[];

  // A picture of another size gets a stride that holds a 10-bit row, and the reference plane
  // follows the source plane in a memory image large enough for both
  task automatic set_picture(int width, int height);
    Width   = width;
    Height  = height;
    Stride  = (2 * width + 511) / 512 * 512;
    RefBase = (SrcBase + Stride * height + 'hFFF) / 'h1000 * 'h1000;
    if (RefBase < 'h100000) RefBase = 'h100000;
    tb_mem_init(RefBase + Stride * height > MemBytes ? RefBase + Stride * height : MemBytes);
  endtask

  function automatic int unsigned src_at(int y, int x);
    return src_pic[y*Width+x];
  endfunction

  function automatic int unsigned ref_at(int y, int x);
    return ref_pic[y*Width+x];
  endfunction

  function automatic int clamp(int v, int low, int high);
    return v < low ? low : (v > high ? high : v);
  endfunction

  // Window and source read ports, edge replicas outside the picture
  always @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      ref_rd_data[slot] <= 'x;
      src_rd_data[slot] <= 'x;
      if (ref_rd_en[slot] && ref_rd_gnt[slot]) begin
        if (ref_rd_x[slot] > 14'sd4095) far_reads++;
        if (ref_rd_x[slot] == 14'sd8191) last_column_reads++;
        if (ref_rd_y[slot] > 14'sd4095) deep_reads++;
        for (int i = 0; i < PatchSide; i++) begin
          ref_rd_data[slot][i] <= Bits'(ref_at(
              clamp(
                  int'($signed(ref_rd_y[slot])), 0, Height - 1
              ),
              clamp(
                  int'($signed(ref_rd_x[slot])) + i, 0, Width - 1)
          ));
        end
      end
      if (src_rd_en[slot] && src_rd_gnt[slot]) begin
        for (int i = 0; i < BlockSide; i++) begin
          src_rd_data[slot][i] <= Bits'(src_at(
              clamp(
                  64 * int'(tok_held.ctu_y) + int'(src_rd_y[slot]), 0, Height - 1
              ),
              clamp(
                  64 * int'(tok_held.ctu_x) + int'(src_rd_x[slot]) + i, 0, Width - 1)
          ));
        end
      end
    end
  end

  // Grants, withheld at random with +stall
  always @(negedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      ref_rd_gnt[slot] <= !stall || $urandom_range(3) != 0;
      src_rd_gnt[slot] <= !stall || $urandom_range(3) != 0;
    end
  end

  // Every read must be the one presented a cycle before. A presented read may go unmade only in
  // the cycle after a refusal or a stop, and with +stall each run must reach that case.
  logic [Slots-1:0] ref_presented_q;
  logic signed [Slots-1:0][13:0] ref_presented_x_q;
  logic signed [Slots-1:0][13:0] ref_presented_y_q;
  logic [Slots-1:0] src_presented_q;
  logic [Slots-1:0][5:0] src_presented_y_q;
  logic [Slots-1:0] refused_q;
  logic stopped_q;
  int refusals;
  int unmade_reads;
  int read_errors;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        logic unmade;
        if (ref_rd_en[slot] && !(ref_presented_q[slot] && ref_rd_x[slot] == ref_presented_x_q[slot] &&
                                 ref_rd_y[slot] == ref_presented_y_q[slot])) begin
          $error("tb_fme: slot %0d reference read (%0d,%0d) not presented", slot, ref_rd_x[slot],
                 ref_rd_y[slot]);
          read_errors++;
        end
        if (src_rd_en[slot] && !(src_presented_q[slot] && src_rd_y[slot] == src_presented_y_q[slot]))
        begin
          $error("tb_fme: slot %0d source read of row %0d not presented", slot, src_rd_y[slot]);
          read_errors++;
        end
        unmade = (ref_presented_q[slot] && !ref_rd_en[slot]) ||
            (src_presented_q[slot] && !src_rd_en[slot]);
        if (unmade && refused_q[slot]) unmade_reads++;
        else if (unmade && !stopped_q) begin
          $error("tb_fme: slot %0d presented read not made without a refusal", slot);
          read_errors++;
        end
        if ((ref_rd_en[slot] && !ref_rd_gnt[slot]) || (src_rd_en[slot] && !src_rd_gnt[slot])) begin
          refusals++;
        end
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      refused_q[slot] <= (ref_rd_en[slot] && !ref_rd_gnt[slot]) ||
          (src_rd_en[slot] && !src_rd_gnt[slot]);
    end
    stopped_q <= job_start || abort;
    ref_presented_q <= ref_next_en;
    ref_presented_x_q <= ref_next_x;
    ref_presented_y_q <= ref_next_y;
    src_presented_q <= src_next_en;
    src_presented_y_q <= src_next_y;
  end

  // Final-prediction stream, taken at random with +stall. Every beat is compared with the
  // model's blocks in stream order, so a lost or repeated beat shows as a mismatch.
  localparam int BiBeats = BiBlocks / Slots;

  int bi_beats;
  int bi_errors;
  int bi_blocks_checked;
  logic bi_held;
  bi_block_t [Slots-1:0] bi_last;

  always @(negedge clk) bi_ready <= !stall || $urandom_range(2) != 0;

  always @(posedge clk) begin
    if (rst_n && bi_held && (!bi_valid || bi !== bi_last)) begin
      $error("tb_fme: beat withdrawn or changed while held");
      bi_errors++;
    end
    bi_held <= rst_n && bi_valid && !bi_ready;
    bi_last <= bi;
    if (rst_n && bi_valid && bi_ready) begin
      if (!Cfg.Bi || !job.bi || bi_beats >= BiBeats || bi_lambda !== LambdaBits'(lambda)) begin
        $error("tb_fme: unexpected beat %0d", bi_beats);
        bi_errors++;
      end else begin
        for (int slot = 0; slot < Slots; slot++) begin
          automatic int b = Slots * bi_beats + slot;
          int got[134];
          for (int i = 0; i < 64; i++) begin
            got[i] = int'($signed(bi[slot].pred[i]));
            got[64+i] = int'(bi[slot].src[i]);
          end
          got[128] = int'(bi[slot].entry);
          got[129] = int'(bi[slot].first);
          got[130] = int'(bi[slot].last);
          got[131] = int'($signed(bi[slot].mv.x));
          got[132] = int'($signed(bi[slot].mv.y));
          got[133] = int'(bi[slot].mvd_bits);
          if (!bi[slot].valid) begin
            $error("tb_fme: block %0d not valid", b);
            bi_errors++;
          end
          for (int field = 0; field < 134; field++) begin
            if (got[field] != tb_fme_bi_block(b, field)) begin
              bi_errors++;
              if (bi_errors < 20) begin
                $error("tb_fme: block %0d field %0d got %0d want %0d", b, field, got[field],
                       tb_fme_bi_block(b, field));
              end
            end
          end
        end
        bi_blocks_checked += Slots;
      end
      bi_beats++;
    end
  end

  // Integer results of the lane, read by address as from tme_mvp
  pu_result_t integer_res[PusLane];
  ctu_token_t tok_held;
  int releases;

  always @(posedge clk) begin
    up_res <= integer_res[up_addr];
    if (up_release && rst_n) releases <= releases + 1;
  end

  // Stimulus
  int seed;
  int errors;
  int checked;
  int refined_pus;
  int aborts;
  int range_x;
  int range_y;
  int bit10;
  int amp;
  int metric;
  int clip;
  int lambda;
  int metrics_seen[2];
  int clipped_jobs;
  int bi_all;
  bit full_range;
  int far_reads;
  int last_column_reads;
  int deep_reads;

  function automatic int draw(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic make_pictures(int flat);
    int max_value = bit10 ? 1023 : 255;
    src_pic = new[Width * Height];
    ref_pic = new[Width * Height];
    for (int y = 0; y < Height; y++) begin
      for (int x = 0; x < Width; x++) begin
        int base = (3 * x + 5 * y + ((x * y) >> 4)) % (max_value + 1);
        ref_pic[y*Width+x] = flat ? max_value / 2 : clamp(base + draw(-20, 20), 0, max_value);
        src_pic[y*Width+x] = flat ? max_value / 2 : clamp(
            int'(ref_at(
                clamp(y + 3, 0, Height - 1), clamp(x - 5, 0, Width - 1)
            )) + draw(
                -12, 12
            ),
            0,
            max_value
        );
        if (!flat && draw(0, 99) == 0) src_pic[y*Width+x] = draw(0, max_value);
      end
    end
    for (int y = 0; y < Height; y++) begin
      for (int x = 0; x < Width; x++) begin
        int unsigned s_addr = SrcBase + (bit10 ? 2 : 1) * x + Stride * y;
        int unsigned r_addr = RefBase + (bit10 ? 2 : 1) * x + Stride * y;
        tb_mem_write8(s_addr, src_at(y, x) & 255);
        tb_mem_write8(r_addr, ref_at(y, x) & 255);
        if (bit10) begin
          tb_mem_write8(s_addr + 1, src_at(y, x) >> 8);
          tb_mem_write8(r_addr + 1, ref_at(y, x) >> 8);
        end
      end
    end
    tb_fme_planes(SrcBase, RefBase, Stride);
  endtask

  // A metric or clip of -1 is drawn at random
  task automatic start_job(int refine, int flat, int want_metric = -1, int want_clip = -1,
                           int bi_job = bi_all);
    metric = want_metric >= 0 ? want_metric : draw(0, 1);
    clip   = want_clip >= 0 ? want_clip : (draw(0, 2) == 0 ? 0 : draw(1, 40));
    if (refine) begin
      metrics_seen[metric]++;
      if (clip != 0) clipped_jobs++;
    end
    bit10 = Large ? draw(0, 1) : 0;
    amp   = Large ? draw(0, 1) : 0;
    if (full_range) begin
      range_x = Cfg.RangeX;
      range_y = Cfg.RangeY;
    end else begin
      range_x = draw(1, 4) == 1 ? Cfg.RangeX : draw(8, Cfg.RangeX);
      range_y = draw(1, 4) == 1 ? Cfg.RangeY : draw(8, Cfg.RangeY);
    end
    tb_fme_setup(int'(Large), Width, Height, bit10, range_x, range_y, amp, metric, clip);
    make_pictures(flat);
    job = '0;
    job.width = WidthBits'(Width);
    job.height = HeightBits'(Height);
    job.bit10 = 1'(bit10);
    job.num_refs = bi_job ? 2'd2 : 2'd1;
    job.bi = 1'(bi_job);
    job.refine = 1'(refine);
    job.amp = 1'(amp);
    job.metric_sad = metric == int'(MetricSad);
    job.satd_clip = ClipBits'(clip);
    job.range_x = 8'(range_x);
    job.range_y = 8'(range_y);
    job.ctu_cols = CtuColCountBits'((Width + 63) / 64);
    job.ctu_rows = CtuRowCountBits'((Height + 63) / 64);
    job.block_cols = BlockColCountBits'((Width + 15) / 16);
    job.block_rows = BlockRowCountBits'((Height + 15) / 16);
    job.tile_cols = job.ctu_cols;
    job.tile_last_col = CtuColBits'(job.ctu_cols - 1'b1);
    job.tile_ctus = CtuCountBits'(int'(job.ctu_cols) * int'(job.ctu_rows));
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // One CTU: integer results, predictors, mark and token, then the check
  task automatic run_ctu(int cx, int cy, int refine, int edge_mvs, int abort_after = 0);
    int start_cycle;
    int cycles;
    lambda = draw(0, 3) == 0 ? 0 : draw(1, 3000);
    info = '0;
    info.lambda = LambdaBits'(lambda);
    for (int unit = 0; unit < NumUnits; unit++) begin
      int x = draw(-4 * range_x, 4 * range_x - 4);
      int y = draw(-4 * range_y, 4 * range_y - 4);
      info.mvp[unit].x = QmvBits'(x);
      info.mvp[unit].y = QmvBits'(y);
      tb_fme_mvp(unit, x, y);
    end
    for (int p = 0; p < PusLane; p++) begin
      int mx = edge_mvs && draw(
          0, 1
      ) ? (draw(
          0, 1
      ) ? range_x - 1 : -range_x) : draw(
          -range_x, range_x - 1
      );
      int my = edge_mvs && draw(
          0, 1
      ) ? (draw(
          0, 1
      ) ? range_y - 1 : -range_y) : draw(
          -range_y, range_y - 1
      );
      int sad = draw(0, 60000);
      int cost = draw(0, 3) == 0 ? 1000 : draw(0, 2000);
      integer_res[p] = '0;
      integer_res[p].mv.x = QmvBits'(4 * mx);
      integer_res[p].mv.y = QmvBits'(4 * my);
      integer_res[p].sad = SadBits'(sad);
      integer_res[p].cost = CostBits'(cost);
      tb_fme_entry(p, 4 * mx, 4 * my, sad, cost);
    end
    if (refine) tb_fme_refine(cx, cy, lambda);
    tb_fme_bi_ctu(cx, cy);
    bi_beats = 0;

    tok = '0;
    tok.ctu_x = CtuColBits'(cx);
    tok.ctu_y = CtuRowBits'(cy);
    tok_held = tok;
    mark = '0;
    mark.ctu_x = CtuColBits'(cx);
    mark.ctu_y = CtuRowBits'(cy);
    @(negedge clk);
    mark_valid = 1'b1;
    @(negedge clk);
    mark_valid = 1'b0;
    tok_valid  = 1'b1;
    while (!tok_ready) @(negedge clk);
    start_cycle = cycle;
    @(negedge clk);
    tok_valid = 1'b0;

    // Abort in mid-refinement: nothing is offered, and the unit goes idle
    if (abort_after > 0) begin
      repeat (abort_after) begin
        @(negedge clk);
        if (out_valid) begin
          $error("tb_fme: CTU offered %0d cycles before the abort",
                 abort_after + start_cycle - cycle);
          errors++;
        end
      end
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      repeat (4) @(negedge clk);
      if (!idle || out_valid || bi_valid) begin
        $error("tb_fme: not idle after the abort");
        errors++;
      end
      aborts++;
      return;
    end

    while (!out_valid) @(negedge clk);
    cycles = cycle - start_cycle;
    if (bi_beats != ((Cfg.Bi && job.bi) ? BiBeats : 0)) begin
      $error("tb_fme: CTU offered after %0d beats", bi_beats);
      errors++;
    end
    $display(
        "tb_fme: CTU (%0d,%0d) refine %0d bi %0d bit10 %0d amp %0d metric %0d clip %0d: %0d cycles",
        cx, cy, refine, job.bi, bit10, amp, metric, clip, cycles);
    if (out_tok !== tok_held) begin
      $error("tb_fme: token changed");
      errors++;
    end
    repeat (draw(0, 20)) @(negedge clk);
    out_ready = 1'b1;
    @(negedge clk);
    out_ready = 1'b0;
    check_results(refine);
    res_release = 1'b1;
    @(negedge clk);
    res_release = 1'b0;
  endtask

  task automatic check_results(int refine);
    for (int q = 0; q < PusLane; q++) begin
      res_addr = PuIndexBits'(q);
      @(negedge clk);
      begin
        int want[7];
        int got [7];
        if (refine) begin
          for (int field = 0; field < 7; field++) want[field] = tb_fme_result(q, field);
        end else begin
          want = '{
              int'(integer_res[q].mv.x),
              int'(integer_res[q].mv.y),
              int'(integer_res[q].sad),
              0,
              int'(integer_res[q].cost),
              0,
              0
          };
        end
        got = '{
            int'(res.mv.x),
            int'(res.mv.y),
            int'(res.sad),
            int'(res.satd),
            int'(res.cost),
            int'(res.refined),
            int'(res.satd_valid)
        };
        refined_pus += want[5];
        checked++;
        if (got != want) begin
          errors++;
          if (errors < 20) begin
            $error(
                "tb_fme: PU %0d got mv (%0d,%0d) sad %0d satd %0d cost %0d r %0d v %0d, want mv (%0d,%0d) sad %0d satd %0d cost %0d r %0d v %0d",
                q, got[0], got[1], got[2], got[3], got[4], got[5], got[6], want[0], want[1],
                want[2], want[3], want[4], want[5], want[6]);
          end
        end
      end
    end
  endtask

  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    string scenario;
    // Reset falls at time 0, so the asynchronous reset acts before the first edge
    rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    stall = $test$plusargs("stall");
    bi_all = scenario == "bi";
    bi_beats = 0;
    bi_errors = 0;
    bi_blocks_checked = 0;
    bi_held = 1'b0;
    refusals = 0;
    unmade_reads = 0;
    read_errors = 0;
    void'($value$plusargs("seed=%d", seed));
    tb_mem_init(MemBytes);
    full_range = 0;
    far_reads = 0;
    last_column_reads = 0;
    deep_reads = 0;
    job_start = 1'b0;
    abort = 1'b0;
    tok_valid = 1'b0;
    mark_valid = 1'b0;
    out_ready = 1'b0;
    res_release = 1'b0;
    res_addr = '0;
    releases = 0;
    errors = 0;
    checked = 0;
    refined_pus = 0;
    aborts = 0;
    metrics_seen = '{0, 0};
    clipped_jobs = 0;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Both metrics, with and without a clip
    start_job(1, 0, int'(MetricSatd), draw(1, 40));
    run_ctu(0, 0, 1, 0);
    run_ctu(3, 1, 1, 1);
    start_job(1, 0, int'(MetricSad), draw(0, 1) * draw(1, 40));
    run_ctu(1, 2, 1, 1);
    // Aborts stay below 2,843 cycles, the shortest refined CTU (large build, no stalls)
    if (scenario == "abort") begin
      start_job(1, 0, -1, -1, int'(Large));
      run_ctu(2, 1, 1, 0, draw(1, 2800));
      start_job(1, 0, -1, -1, int'(Large));
      run_ctu(1, 1, 1, 0, draw(100, 2000));
      start_job(1, 0);
      run_ctu(0, 1, 1, 1);
    end
    if (scenario == "long") begin
      start_job(1, 1, int'(MetricSatd), 0);
      run_ctu(2, 2, 1, 0);
      start_job(1, 0, int'(MetricSatd), 0);
      run_ctu(3, 2, 1, 1);
    end
    start_job(0, 0);
    run_ctu(2, 0, 0, 0);

    // CTUs at the far right of an 8192-wide picture, on both sides of its middle, and in the
    // last rows of a picture of 68 CTU rows, at the full range with edge MVs. Reads past column
    // 8191 are presented at 8191.
    if (scenario == "tile") begin
      full_range = 1;
      set_picture(8192, 136);
      start_job(1, 0, -1, -1, int'(Large));
      run_ctu(127, 1, 1, 1);
      run_ctu(64, 2, 1, 1);
      start_job(1, 0);
      run_ctu(63, 0, 1, 1);
      run_ctu(126, 2, 1, 1);
      set_picture(200, 4352);
      start_job(1, 0, -1, -1, int'(Large));
      run_ctu(3, 67, 1, 1);
      run_ctu(0, 64, 1, 1);
      full_range = 0;
      if (far_reads == 0 || last_column_reads == 0 || deep_reads == 0) begin
        $error("tb_fme: %0d reads right of 4095, %0d at 8191, %0d below row 4095", far_reads,
               last_column_reads, deep_reads);
        errors++;
      end
      $display("tb_fme: %0d reads right of 4095, %0d at 8191, %0d below row 4095", far_reads,
               last_column_reads, deep_reads);
    end

    if (releases < 4 + (scenario == "long" ? 2 : 0) + (scenario == "abort" ? 1 : 0) +
            (scenario == "tile" ? 6 : 0) ||
        releases > 4 + aborts + (scenario == "long" ? 2 : 0) + (scenario == "abort" ? 1 : 0) +
            (scenario == "tile" ? 6 : 0)) begin
      $error("tb_fme: %0d upstream releases", releases);
      errors++;
    end
    if (metrics_seen[MetricSatd] == 0 || metrics_seen[MetricSad] == 0 || clipped_jobs == 0) begin
      $error("tb_fme: metrics or clip not exercised");
      errors++;
    end
    if (bi_all && Cfg.Bi && bi_blocks_checked == 0) begin
      $error("tb_fme: no final-prediction block checked");
      errors++;
    end
    errors += bi_errors + read_errors;
    if (stall && (refusals == 0 || unmade_reads == 0)) begin
      $error("tb_fme: %0d refusals and %0d presented reads left unmade after one", refusals,
             unmade_reads);
      errors++;
    end
    if (refined_pus == 0) begin
      $error("tb_fme: no PU was refined");
      errors++;
    end
    $display("tb_fme: %0d refusals, %0d presented reads left unmade after one", refusals,
             unmade_reads);
    $display("tb_fme: %0d entries checked, %0d refined, %0d blocks checked, %0d errors", checked,
             refined_pus, bi_blocks_checked, errors);
    if (errors != 0) $error("tb_fme: FAILED");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $error("tb_fme: timeout");
    $finish;
  end

endmodule
