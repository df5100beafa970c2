// Unit testbench of tme_out with stubs of the result buffers, a stream sink and a write slave
module tb_out #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int Lanes = Large ? 2 : 1;
  localparam int Shapes = Large ? 13 : 5;
  localparam int PusPerLane = Large ? 337 : 169;
  localparam int RecordBeats = Large ? 762 : 172;
  localparam int BusBytes = Large ? 32 : 16;
  localparam int DataBits = 8 * BusBytes;
  localparam int MaxCtus = 136;
  localparam int TokenGapMax = 30;
  localparam int MarkPct = 10;

  typedef logic [127:0] beat_t;

  // One PU of a lane list: unit, CU rectangle in the CTU and shape position
  typedef struct {
    int unit;
    int cu_x;
    int cu_y;
    int cu_size;
    int shape;
  } pu_t;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  job_t job;
  logic job_start;
  logic abort;
  logic tok_valid;
  logic tok_ready;
  ctu_token_t tok;
  search_info_t [Cfg.Lanes-1:0] info;
  logic mark_valid;
  mark_t mark;
  logic [Cfg.Lanes-1:0][PuIndexBits-1:0] res_addr;
  pu_result_t [Cfg.Lanes-1:0] res;
  logic [Cfg.Lanes-1:0] res_release;
  logic [BiEntryBits-1:0] bi_addr;
  bi_result_t bi_res;
  logic bi_release;
  rec_req_t rec_req;
  rec_rsp_t rec_rsp;
  axi_ax_t aw;
  logic aw_valid;
  logic aw_ready;
  logic [DataBits-1:0] w_data;
  logic [DataBits/8-1:0] w_strb;
  logic w_last;
  logic w_valid;
  logic w_ready;
  logic [1:0] b_resp;
  logic b_valid;
  logic b_ready;
  logic line_valid;
  line_update_t line;
  logic line_done;
  logic record_done;
  logic job_end;
  logic marked_out;
  logic wr_err;
  logic idle;

  always #5 clk = ~clk;

  tme_out #(
      .Cfg(Cfg)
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
      .res_addr_o   (res_addr),
      .res_i        (res),
      .res_release_o(res_release),
      .bi_addr_o    (bi_addr),
      .bi_res_i     (bi_res),
      .bi_release_o (bi_release),
      .rec_req_o    (rec_req),
      .rec_rsp_i    (rec_rsp),
      .aw_o         (aw),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last),
      .w_valid_o    (w_valid),
      .w_ready_i    (w_ready),
      .b_resp_i     (b_resp),
      .b_valid_i    (b_valid),
      .b_ready_o    (b_ready),
      .line_valid_o (line_valid),
      .line_o       (line),
      .line_done_o  (line_done),
      .record_done_o(record_done),
      .job_end_o    (job_end),
      .marked_o     (marked_out),
      .wr_err_o     (wr_err),
      .idle_o       (idle)
  );

  // Test state
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  pu_t pus[$];
  int bi_pu[$];
  int ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int b_delay_min;
  int b_delay_max;
  int err_pct;

  // Job under test
  int width;
  int height;
  int ctu_cols;
  int ctu_rows;
  int block_cols;
  int block_rows;
  int tile_first;
  int tile_cols;
  int refs;
  bit amp_on;
  bit bi_on;
  int ctus;

  // Per CTU stimulus
  search_info_t ctu_info[MaxCtus][2];
  mark_t ctu_mark[MaxCtus];
  pu_result_t results[MaxCtus][2][$];
  bi_result_t bi_results[MaxCtus][85];

  // Observed
  beat_t records[$][$];
  beat_t partial[$];
  longint record_first_offer[$];
  longint record_last_beat[$];
  longint offer_started;
  bit offering;
  longint last_tlast_cycle;
  longint last_b_cycle;
  longint job_end_cycle;
  int job_ends;
  int marked_count;
  int wr_err_count;
  int released;
  int tokens_sent;
  int marks_sent;
  int line_updates[$];
  line_update_t lines[$];
  int line_dones;
  bit stop_feed;
  longint abort_cycle;
  logic [7:0] memory[longint];
  bit written[longint];

  always @(posedge clk) cycle <= cycle + 1;

  // CTU watchdog. While a job is open, every CTU must be released, and the job must end or go
  // idle after an abort, within ctu_limit cycles of the previous such event. A fault that stalls
  // the stage, or keeps it writing past its CTU, then stops the test at once instead of at the
  // global timeout.
  bit job_open;
  int ctu_limit;
  longint ctu_quiet;
  longint ctu_quiet_max;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_out: %s", what);
    end
  endfunction

  // Picture position of the job's CTU n in tile scan
  function automatic int ctu_col(int n);
    return tile_first + n % tile_cols;
  endfunction

  function automatic int ctu_row(int n);
    return n / tile_cols;
  endfunction

  // PU lists as the specification builds them
  function automatic void build_lists();
    pus.delete();
    bi_pu.delete();
    for (int s = 0; s < Shapes; s++) pus.push_back('{0, 0, 0, 64, s});
    bi_pu.push_back(0);
    for (int k = 0; k < 4; k++) begin
      int qx;
      int qy;
      qx = 32 * (k % 2);
      qy = 32 * (k / 2);
      bi_pu.push_back(pus.size());
      for (int s = 0; s < Shapes; s++) pus.push_back('{1 + k, qx, qy, 32, s});
      for (int c = 0; c < 4; c++) begin
        bi_pu.push_back(pus.size());
        for (int s = 0; s < Shapes; s++) begin
          pus.push_back('{1 + k, qx + 16 * (c % 2), qy + 16 * (c / 2), 16, s});
        end
      end
      for (int c = 0; c < 16; c++) begin
        bi_pu.push_back(pus.size());
        pus.push_back('{1 + k, qx + 8 * ((c & 1) + 2 * ((c >> 2) & 1)),
                      qy + 8 * (((c >> 1) & 1) + 2 * ((c >> 3) & 1)), 8, 0});
      end
    end
    check(pus.size() == PusPerLane, "PU list length");
    check(bi_pu.size() == 85, "bi list length");
  endfunction

  // Lane PU index of the 16x16 2Nx2N PU over block (bx, by) of the CTU
  function automatic int block_pu(int bx, int by);
    foreach (pus[p]) begin
      if (pus[p].cu_size == 16 && pus[p].shape == 0 && pus[p].cu_x == 16 * bx &&
          pus[p].cu_y == 16 * by)
        return p;
    end
    return -1;
  endfunction

  function automatic beat_t entry_beat(int p, bit in_picture, bit has, pu_result_t r);
    beat_t b;
    b = '0;
    if (has) begin
      b[15:0] = r.mv.x;
      b[31:16] = r.mv.y;
      b[55:32] = r.sad;
      b[79:56] = r.satd;
      b[107:80] = r.cost;
      b[108] = 1'b1;
      b[110] = r.refined;
      b[111] = r.satd_valid;
    end
    b[109] = in_picture;
    b[120:112] = 9'(p);
    return b;
  endfunction

  function automatic beat_t bi_beat(int p, bit in_picture, bit has, bi_result_t r);
    beat_t b;
    b = '0;
    if (has) begin
      b[11:0] = r.mv_l0.x[11:0];
      b[23:12] = r.mv_l0.y[11:0];
      b[35:24] = r.mv_l1.x[11:0];
      b[47:36] = r.mv_l1.y[11:0];
      b[67:48] = r.sad;
      b[91:68] = r.satd;
      b[114:92] = r.cost;
      b[115] = 1'b1;
      b[117] = job.refine;
      b[118] = 1'b1;
    end
    b[116] = in_picture;
    b[127:119] = 9'(p);
    return b;
  endfunction

  function automatic beat_t expected_beat(int n, int beat);
    int cx;
    int cy;
    bit marked;
    beat_t b;
    cx = ctu_col(n);
    cy = ctu_row(n);
    marked = ctu_mark[n].marked;
    b = '0;
    if (beat == 0) begin
      b[7:0] = 8'(cx);
      b[15:8] = 8'(cy);
      b[31:16] = job.tag;
      b[56] = marked;
      b[57] = cx == tile_first + tile_cols - 1;
      b[58] = cx == tile_first + tile_cols - 1 && cy == ctu_rows - 1;
      b[59] = ctu_mark[n].src_err;
      b[60] = ctu_mark[n].strip_err;
      b[61] = ctu_mark[n].field_err;
      b[62] = job.refine;
      b[63] = job.temporal;
      b[67:66] = 2'(refs);
      b[68] = job.metric_sad;
      b[69] = job.bi;
      b[127:112] = 16'(cy * ctu_cols + cx);
      if (!marked) begin
        b[37:32] = ctu_info[n][0].qp;
        b[55:40] = ctu_info[n][0].lambda;
        for (int l = 0; l < refs; l++) begin
          b[64+l] = ctu_info[n][l].budget_stop;
          b[72+20*l+:20] = ctu_info[n][l].cycles;
        end
      end
    end else if (beat < 3) begin
      int l;
      l = beat - 1;
      if (!marked && l < refs) begin
        for (int u = 0; u < 5; u++) begin
          b[24*u+:12] = ctu_info[n][l].mvp[u].x[11:0];
          b[24*u+12+:12] = ctu_info[n][l].mvp[u].y[11:0];
        end
      end
    end else begin
      int e;
      int l;
      int p;
      bit in_picture;
      bit has;
      e = beat - 3;
      l = e / PusPerLane;
      p = (l < Lanes) ? e % PusPerLane : bi_pu[e-Lanes*PusPerLane];
      in_picture = 64 * cx + pus[p].cu_x + pus[p].cu_size <= width &&
          64 * cy + pus[p].cu_y + pus[p].cu_size <= height;
      if (l < Lanes) begin
        has = l < refs && !marked && (pus[p].shape < 5 || amp_on);
        if (has) b = entry_beat(p, in_picture, 1'b1, results[n][l][p]);
        else b = entry_beat(p, in_picture, 1'b0, '0);
      end else begin
        has = bi_on && !marked;
        b   = bi_beat(p, in_picture, has, bi_results[n][e-Lanes*PusPerLane]);
      end
    end
    return b;
  endfunction

  // Field entry bytes of block (bx, by) of CTU n
  function automatic logic [127:0] field_entry(int n, int bx, int by);
    logic [127:0] e;
    e = '0;
    for (int l = 0; l < refs; l++) begin
      if (!ctu_mark[n].marked) begin
        e[32*l+:16] = results[n][l][block_pu(bx, by)].mv.x;
        e[32*l+16+:16] = results[n][l][block_pu(bx, by)].mv.y;
        e[64+l] = 1'b1;
      end
    end
    return e;
  endfunction

  // Stream sink with back-pressure, one record per TLAST
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_rsp.tready <= 1'b0;
      offering <= 1'b0;
      partial.delete();
    end else begin
      if (rec_req.tvalid && !offering && partial.size() == 0) begin
        record_first_offer.push_back(cycle);
        offering <= 1'b1;
      end
      if (rec_req.tvalid && rec_rsp.tready) begin
        partial.push_back(rec_req.tdata);
        check(rec_req.tlast == (partial.size() == RecordBeats), "TLAST position");
        if (rec_req.tlast) begin
          records.push_back(partial);
          record_last_beat.push_back(cycle);
          partial.delete();
          offering <= 1'b0;
          last_tlast_cycle = cycle;
        end
      end
      rec_rsp.tready <= ($urandom_range(1, 100) <= ready_pct);
    end
  end

  // Stream rules
  beat_t held_data;
  logic  held_last;
  logic  held;
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      if (held) begin
        check(rec_req.tvalid && rec_req.tdata == held_data && rec_req.tlast == held_last,
              "TVALID dropped or TDATA changed before TREADY");
      end
      held <= rec_req.tvalid && !rec_rsp.tready;
      held_data <= rec_req.tdata;
      held_last <= rec_req.tlast;
    end
  end

  // Write slave: addresses and data in order, responses after a random delay
  typedef struct {
    longint addr;
    int beats;
    int beat;
  } burst_t;
  burst_t aw_queue[$];
  longint b_due[$];
  bit b_error[$];
  longint aw_first_offer;
  bit aw_offering;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      b_valid <= 1'b0;
      b_resp <= '0;
      aw_offering <= 1'b0;
      aw_queue.delete();
      b_due.delete();
      b_error.delete();
    end else begin
      if (aw_valid && !aw_offering) begin
        aw_first_offer = cycle;
        aw_offering <= 1'b1;
        check(stop_feed == 0 || abort_cycle < 0 || cycle <= abort_cycle,
              "burst offered after the abort");
      end
      if (aw_valid && aw_ready) begin
        check(
            aw.id == IdWrite && aw.burst == AxiBurstIncr && aw.cache == 4'b0011 &&
                  aw.size == 3'($clog2(
            BusBytes)), "AW attributes");
        check(aw.addr % 64 == 0 && (aw.len + 1) * BusBytes <= 64, "AW row burst");
        aw_queue.push_back('{aw.addr, aw.len + 1, 0});
        aw_offering <= 1'b0;
      end
      if (w_valid && w_ready) begin
        check(aw_queue.size() != 0, "W beat before its address");
        if (aw_queue.size() != 0) begin
          for (int k = 0; k < BusBytes; k++) begin
            if (w_strb[k]) begin
              longint a;
              a = aw_queue[0].addr + BusBytes * aw_queue[0].beat + k;
              memory[a] = w_data[8*k+:8];
              written[a] = 1'b1;
            end
          end
          aw_queue[0].beat++;
          check(w_last == (aw_queue[0].beat == aw_queue[0].beats), "WLAST position");
          if (w_last) begin
            void'(aw_queue.pop_front());
            b_due.push_back(cycle + $urandom_range(b_delay_min, b_delay_max));
            b_error.push_back($urandom_range(1, 100) <= err_pct);
          end
        end
      end
      if (b_valid && b_ready) begin
        last_b_cycle = cycle;
        if (b_resp[1]) wr_err_count++;
      end
      if (!b_valid || b_ready) begin
        b_valid <= 1'b0;
        if (b_due.size() != 0 && b_due[0] <= cycle) begin
          void'(b_due.pop_front());
          b_valid <= 1'b1;
          b_resp  <= b_error.pop_front() ? AxiRespSlverr : AxiRespOkay;
        end
      end
      aw_ready <= ($urandom_range(1, 100) <= aw_ready_pct);
      w_ready  <= ($urandom_range(1, 100) <= w_ready_pct);
    end
  end

  // Result buffers of the lanes, read one cycle after the address
  int oldest;
  always @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (oldest < tokens_sent && l < refs) begin
        res[l] <= results[oldest][l][res_addr[l]];
      end else begin
        res[l] <= 'x;
      end
    end
    if (oldest < tokens_sent && bi_on && bi_addr < 85) bi_res <= bi_results[oldest][bi_addr];
    else bi_res <= 'x;
    if (rst_n) check(bi_release == (bi_on && res_release != '0), "bi-prediction release");
    if (rst_n && res_release != '0) begin
      for (int l = 0; l < Lanes; l++) begin
        check(res_release[l] == (l < refs), "release of a disabled lane");
      end
      oldest   <= oldest + 1;
      released <= released + 1;
    end
  end

  // Line-buffer updates
  always @(posedge clk) begin
    if (rst_n && line_valid) lines.push_back(line);
    if (rst_n && line_done) line_dones <= line_dones + 1;
    if (rst_n && job_end) begin
      job_ends <= job_ends + 1;
      job_end_cycle = cycle;
    end
    if (rst_n && marked_out) marked_count <= marked_count + 1;
  end

  // Write errors are reported one cycle after the response
  logic b_error_seen;
  always @(posedge clk) begin
    b_error_seen <= rst_n && b_valid && b_ready && b_resp[1];
    if (rst_n) check(wr_err == b_error_seen, "write error pulse");
  end

  // Stimulus of one job, a whole picture
  task automatic make_job(input int tag);
    width = 8 * $urandom_range(1, Large ? 40 : 48);
    height = 8 * $urandom_range(1, 24);
    tile_first = 0;
    tile_cols = (width + 63) / 64;
    fill_job(tag);
  endtask

  // A tile of count CTU columns from column first, where 0 runs to the last column
  task automatic make_tile_job(input int tag, input int picture_width, input int picture_height,
                               input int first, input int count);
    width = picture_width;
    height = picture_height;
    tile_first = first;
    tile_cols = (count == 0) ? (width + 63) / 64 - first : count;
    fill_job(tag);
    job.tile_col_count = 8'(count);
  endtask

  task automatic fill_job(input int tag);
    int stride_blocks;
    ctu_cols = (width + 63) / 64;
    ctu_rows = (height + 63) / 64;
    block_cols = (width + 15) / 16;
    block_rows = (height + 15) / 16;
    refs = $urandom_range(1, Lanes);
    amp_on = Large && $urandom_range(0, 1);
    bi_on = Large && refs == 2 && $urandom_range(0, 3) != 0;
    ctus = tile_cols * ctu_rows;
    stride_blocks = (16 * block_cols + 63) / 64;
    job = '0;
    job.tag = 16'(tag);
    job.width = WidthBits'(width);
    job.height = HeightBits'(height);
    job.num_refs = 2'(refs);
    job.temporal = $urandom_range(0, 1);
    job.refine = $urandom_range(0, 1);
    job.amp = amp_on;
    job.bi = bi_on;
    job.metric_sad = $urandom_range(0, 1);
    job.satd_clip = 8'($urandom());
    job.fout_base = 64 * $urandom_range(0, 1000) + 32'h1000_0000;
    job.fout_stride = 64 *
        $urandom_range(stride_blocks, (stride_blocks > 20) ? stride_blocks + 4 : 20);
    job.ctu_cols = CtuColCountBits'(ctu_cols);
    job.ctu_rows = CtuRowCountBits'(ctu_rows);
    job.block_cols = BlockColCountBits'(block_cols);
    job.block_rows = BlockRowCountBits'(block_rows);
    job.tile_first_col = CtuColBits'(tile_first);
    job.tile_cols = CtuColCountBits'(tile_cols);
    job.tile_last_col = CtuColBits'(tile_first + tile_cols - 1);
    job.tile_ctus = CtuCountBits'(ctus);
    check(ctus <= MaxCtus, "job larger than the bench holds");
    for (int n = 0; n < ctus; n++) begin
      logic [2:0] flags;
      flags = ($urandom_range(1, 100) <= 25) ? 3'($urandom_range(1, 7)) : 3'b0;
      ctu_mark[n] = '0;
      ctu_mark[n].ctu_x = CtuColBits'(ctu_col(n));
      ctu_mark[n].ctu_y = CtuRowBits'(ctu_row(n));
      ctu_mark[n].src_err = flags[0];
      ctu_mark[n].strip_err = flags[1];
      ctu_mark[n].field_err = flags[2];
      ctu_mark[n].marked = |flags;
      for (int l = 0; l < 2; l++) begin
        ctu_info[n][l] = '0;
        if (l < refs) begin
          ctu_info[n][l].budget_stop = $urandom_range(0, 1);
          ctu_info[n][l].cycles = 20'($urandom());
          ctu_info[n][l].qp = 6'($urandom_range(0, 51));
          ctu_info[n][l].lambda = 16'($urandom());
          for (int u = 0; u < 5; u++) begin
            ctu_info[n][l].mvp[u].x = 16'($signed(12'($urandom())));
            ctu_info[n][l].mvp[u].y = 16'($signed(12'($urandom())));
          end
        end
        if (l == 1) begin
          ctu_info[n][1].qp = ctu_info[n][0].qp;
          ctu_info[n][1].lambda = ctu_info[n][0].lambda;
        end
        results[n][l].delete();
        for (int p = 0; p < PusPerLane; p++) begin
          pu_result_t r;
          r.mv.x = 16'($urandom());
          r.mv.y = 16'($urandom());
          r.sad = 24'($urandom());
          r.satd = 24'($urandom());
          r.cost = 28'($urandom());
          r.refined = $urandom_range(0, 1);
          r.satd_valid = $urandom_range(0, 1);
          results[n][l].push_back(r);
        end
      end
      for (int e = 0; e < 85; e++) begin
        bi_results[n][e] = '0;
        bi_results[n][e].valid = 1'b1;
        bi_results[n][e].mv_l0.x = 16'($signed(12'($urandom())));
        bi_results[n][e].mv_l0.y = 16'($signed(12'($urandom())));
        bi_results[n][e].mv_l1.x = 16'($signed(12'($urandom())));
        bi_results[n][e].mv_l1.y = 16'($signed(12'($urandom())));
        bi_results[n][e].sad = BiSadBits'($urandom());
        bi_results[n][e].satd = BiSatdBits'($urandom());
        bi_results[n][e].cost = BiCostBits'($urandom());
      end
    end
  endtask

  // Tokens in raster order while at most two result buffers are held
  task automatic feed_tokens();
    while (tokens_sent < ctus && !stop_feed) begin
      int n;
      n = tokens_sent;
      if (n - released >= 2) begin
        @(negedge clk);
        continue;
      end
      repeat ($urandom_range(0, TokenGapMax)) @(negedge clk);
      if (stop_feed) break;
      tok = '0;
      tok.ctu_x = CtuColBits'(ctu_col(n));
      tok.ctu_y = CtuRowBits'(ctu_row(n));
      tok.last_col = ctu_col(n) == tile_first + tile_cols - 1;
      tok.last_row = ctu_row(n) == ctu_rows - 1;
      tok.src_err = $urandom_range(0, 1);
      for (int l = 0; l < Lanes; l++) info[l] = ctu_info[n][l];
      tokens_sent++;
      tok_valid = 1'b1;
      do @(posedge clk); while (!tok_ready);
      @(negedge clk);
      tok_valid = 1'b0;
      tok = 'x;
    end
  endtask

  // Marks in raster order, up to three ahead of the released CTUs
  task automatic feed_marks();
    while (marks_sent < ctus && !stop_feed) begin
      @(negedge clk);
      if (marks_sent - released < 3 && $urandom_range(1, 100) <= MarkPct) begin
        mark = ctu_mark[marks_sent];
        mark_valid = 1'b1;
        marks_sent++;
        @(negedge clk);
        mark_valid = 1'b0;
        mark = 'x;
      end
    end
  endtask

  // Four times the mean cycles of one CTU under the job's back-pressure: every record beat, four
  // row bursts of the field, the slowest write response, and the testbench's own token and mark
  // waits. A CTU takes well under a quarter of this in every job of the list (the longest is
  // printed with each job), and the sum of hundreds of beats strays little from its mean.
  function automatic int ctu_budget();
    int mean;
    mean = RecordBeats * 100 / ready_pct;
    mean += 4 * (100 / aw_ready_pct + (64 / BusBytes) * 100 / w_ready_pct);
    mean += b_delay_max + TokenGapMax + 100 / MarkPct + 16 * Lanes;
    return 4 * mean;
  endfunction

  // A prepared job was made by make_tile_job
  task automatic start_job(input int tag, input bit prepared);
    if (!prepared) make_job(tag);
    ctu_limit = ctu_budget();
    ctu_quiet_max = 0;
    job_open = 1;
    records.delete();
    record_first_offer.delete();
    record_last_beat.delete();
    lines.delete();
    line_dones = 0;
    job_ends = 0;
    marked_count = 0;
    wr_err_count = 0;
    released = 0;
    oldest = 0;
    tokens_sent = 0;
    marks_sent = 0;
    stop_feed = 0;
    abort_cycle = -1;
    last_tlast_cycle = -1;
    last_b_cycle = -1;
    job_end_cycle = -1;
    memory.delete();
    written.delete();
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // Compare records, field and line updates of CTUs 0 to count-1
  task automatic check_ctus(input int count);
    int expected_marked;
    expected_marked = 0;
    check(records.size() == count, $sformatf("%0d records, expected %0d", records.size(), count));
    for (int n = 0; n < records.size() && n < count; n++) begin
      int bad;
      bad = 0;
      if (ctu_mark[n].marked) expected_marked++;
      for (int b = 0; b < RecordBeats; b++) begin
        beat_t want;
        want = expected_beat(n, b);
        if (records[n][b] !== want) begin
          if (bad < 4) begin
            $error("tb_out: CTU %0d beat %0d is %032x, expected %032x", n, b, records[n][b], want);
          end
          bad++;
        end
      end
      check(bad == 0, $sformatf("CTU %0d record, %0d beats differ", n, bad));
    end
    check(marked_count == expected_marked, "marked record pulses");
  endtask

  task automatic check_field(input int count);
    longint expected_bytes;
    expected_bytes = 0;
    for (int n = 0; n < count; n++) begin
      int cx;
      int cy;
      cx = ctu_col(n);
      cy = ctu_row(n);
      for (int by = 0; by < 4 && 4 * cy + by < block_rows; by++) begin
        for (int bx = 0; bx < 4 && 4 * cx + bx < block_cols; bx++) begin
          logic [127:0] want;
          longint a;
          bit ok;
          want = field_entry(n, bx, by);
          a = longint'(job.fout_base) + (4 * cy + by) * longint'(job.fout_stride) + 16 * (4 * cx + bx);
          ok = 1;
          for (int k = 0; k < 16; k++) begin
            if (!written.exists(a + k) || memory[a+k] !== want[8*k+:8]) ok = 0;
          end
          check(ok, $sformatf("field entry of block (%0d, %0d)", 4 * cx + bx, 4 * cy + by));
          expected_bytes += 16;
        end
      end
    end
    check(written.num() == expected_bytes, $sformatf(
          "%0d field bytes written, expected %0d", written.num(), expected_bytes));
  endtask

  task automatic check_lines(input int count);
    int k;
    k = 0;
    for (int n = 0; n < count; n++) begin
      int cx;
      cx = ctu_col(n);
      for (int bx = 0; bx < 4 && 4 * cx + bx < block_cols; bx++) begin
        if (k < lines.size()) begin
          line_update_t u;
          bit ok;
          u  = lines[k];
          ok = u.block_col == 9'(4 * cx + bx);
          for (int l = 0; l < Lanes; l++) begin
            bit v;
            v = l < refs && !ctu_mark[n].marked;
            ok &= u.valid[l] == v;
            if (v) begin
              ok &= u.mv_x[l] == results[n][l][block_pu(bx, 3)].mv.x;
              ok &= u.mv_y[l] == results[n][l][block_pu(bx, 3)].mv.y;
            end else begin
              ok &= u.mv_x[l] == '0 && u.mv_y[l] == '0;
            end
          end
          check(ok, $sformatf("line update %0d of CTU %0d", bx, n));
        end
        k++;
      end
    end
    check(lines.size() == k, $sformatf("%0d line updates, expected %0d", lines.size(), k));
    check(line_dones == count, $sformatf("%0d line-done pulses, expected %0d", line_dones, count));
  endtask

  task automatic run_full_job(input int tag, input bit prepared = 1'b0);
    start_job(tag, prepared);
    fork
      feed_tokens();
      feed_marks();
    join
    fork
      begin
        wait (job_ends != 0);
      end
      begin
        repeat (400000) @(negedge clk);
      end
    join_any
    disable fork;
    repeat (20) @(negedge clk);
    job_open = 0;
    check(job_ends == 1, $sformatf("%0d job-end pulses", job_ends));
    check(
        job_end_cycle == ((last_tlast_cycle > last_b_cycle) ? last_tlast_cycle : last_b_cycle) + 1,
        $sformatf(
        "job end at %0d, last TLAST at %0d, last response at %0d",
        job_end_cycle,
        last_tlast_cycle,
        last_b_cycle
        ));
    check(idle && aw_queue.size() == 0 && b_due.size() == 0, "not idle after the job");
    check(released == ctus, "result buffers not all released");
    check_ctus(ctus);
    check_field(ctus);
    check_lines(ctus);
    if (ready_pct == 100) begin
      foreach (record_last_beat[i]) begin
        check(record_last_beat[i] - record_first_offer[i] == RecordBeats - 1, $sformatf(
              "record %0d took %0d cycles to a ready sink",
              i,
              record_last_beat[i] - record_first_offer[i] + 1
              ));
      end
    end
    $display(
        "tb_out: job %0d, %0dx%0d, tile %0d+%0d, %0d CTUs, %0d lanes, %0d marked, %0d write errors, ends at %0d, longest CTU %0d of %0d cycles",
        tag, width, height, tile_first, tile_cols, ctus, refs, marked_count, wr_err_count, cycle,
        ctu_quiet_max, ctu_limit);
  endtask

  // Abort at a random point, at the first offer of a record, between the issue of a record's
  // first beat and its offer, or while the stage gathers results, then check what was sent
  task automatic run_aborted_job(input int tag, input int mode, input bit prepared = 1'b0);
    int delay;
    start_job(tag, prepared);
    delay = $urandom_range(10, ctus * RecordBeats / 2 + 10);
    fork
      feed_tokens();
      feed_marks();
      begin
        int waited;
        waited = 0;
        forever begin
          @(negedge clk);
          waited++;
          if (job_ends != 0) break;
          if (mode == 0 && waited >= delay) break;
          if (mode == 1 && waited >= delay && rec_req.tvalid && !offering && partial.size() == 0)
            break;
          if (mode == 3 && waited >= delay && int'(dut.state_q) inside {1, 2}) break;
          if (mode == 2 && waited >= delay && dut.u_rec.credits_used_q != '0 &&
              !rec_req.tvalid && !offering && partial.size() == 0)
            break;
        end
        abort = 1'b1;
        abort_cycle = cycle;
        stop_feed = 1;
        @(negedge clk);
        abort = 1'b0;
      end
    join
    fork
      wait (idle);
      repeat (100000) @(negedge clk);
    join_any
    disable fork;
    repeat (5) @(negedge clk);
    job_open = 0;
    check(idle, "not idle after the abort");
    check(job_ends == 0 || job_end_cycle < abort_cycle, "job end after the abort");
    check(partial.size() == 0, "record cut short by the abort");
    foreach (record_first_offer[i]) begin
      check(record_first_offer[i] <= abort_cycle, $sformatf(
            "record %0d first offered at %0d, after the abort at %0d",
            i,
            record_first_offer[i],
            abort_cycle
            ));
    end
    check(aw_queue.size() == 0 && b_due.size() == 0 && !b_valid, "write left open by the abort");
    if (job_ends == 0) check_ctus(records.size());
    $display("tb_out: job %0d aborted at %0d (mode %0d) after %0d of %0d records", tag,
             abort_cycle, mode, records.size(), ctus);
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    job = '0;
    job_open = 0;
    job_start = 1'b0;
    abort = 1'b0;
    tok_valid = 1'b0;
    tok = '0;
    info = '0;
    mark_valid = 1'b0;
    mark = '0;
    ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 4;
    err_pct = 0;
    build_lists();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!rec_req.tvalid && !aw_valid && !w_valid && !b_ready && !line_valid,
          "port active in reset");
    rst_n = 1'b1;

    case (scenario)
      "normal": begin
        b_delay_min = 1;
        run_full_job(1);

        // Last response after the last record, then the other way round
        b_delay_min = 400;
        b_delay_max = 600;
        run_full_job(2);
        ready_pct   = 15;
        b_delay_min = 1;
        b_delay_max = 2;
        run_full_job(3);

        for (int n = 0; n < 4; n++) begin
          ready_pct = $urandom_range(20, 100);
          aw_ready_pct = $urandom_range(20, 100);
          w_ready_pct = $urandom_range(20, 100);
          b_delay_max = $urandom_range(1, 300);
          err_pct = $urandom_range(0, 30);
          run_full_job(4 + n);
        end
      end
      "abort": begin
        b_delay_min = 1;
        for (int n = 0; n < 8; n++) begin
          ready_pct = $urandom_range(20, 100);
          aw_ready_pct = $urandom_range(20, 100);
          w_ready_pct = $urandom_range(20, 100);
          b_delay_max = $urandom_range(1, 200);
          run_aborted_job(10 + 2 * n, n % 4);
          run_full_job(11 + 2 * n);
        end
      end
      "reset": begin
        b_delay_min = 1;
        for (int n = 0; n < 4; n++) begin
          int delay;
          ready_pct = $urandom_range(30, 100);
          aw_ready_pct = $urandom_range(30, 100);
          w_ready_pct = $urandom_range(30, 100);
          b_delay_max = $urandom_range(1, 100);
          start_job(20 + 2 * n, 1'b0);
          delay = $urandom_range(5, ctus * RecordBeats);
          fork
            feed_tokens();
            feed_marks();
            begin
              repeat (delay) @(negedge clk);
              stop_feed = 1;
              rst_n = 1'b0;
              repeat (3) begin
                @(negedge clk);
                check(
                    !rec_req.tvalid && !aw_valid && !w_valid && !b_ready && !line_valid &&
                          !job_end && res_release == '0,
                    "port active in reset");
              end
              tok_valid  = 1'b0;
              mark_valid = 1'b0;
            end
          join
          @(posedge clk);
          rst_n <= 1'b1;
          $display("tb_out: job %0d reset at %0d after %0d records", 20 + 2 * n, cycle,
                   records.size());
          run_full_job(21 + 2 * n);
        end
      end
      "tile": begin
        b_delay_min = 1;

        // Both tiles of a 7680-wide picture, a middle tile and a one-column tile
        make_tile_job(40, 7680, 128, 0, 60);
        run_full_job(40, 1'b1);
        make_tile_job(41, 7680, 128, 60, 0);
        run_full_job(41, 1'b1);
        make_tile_job(42, 7680, 120, 30, 40);
        run_full_job(42, 1'b1);
        make_tile_job(43, 1000, 136, 7, 1);
        run_full_job(43, 1'b1);

        // Pictures of 8192 columns, and of 8168 with a right edge inside the last CTU
        make_tile_job(44, 8192, 64, 0, 64);
        run_full_job(44, 1'b1);
        make_tile_job(45, 8192, 72, 64, 0);
        run_full_job(45, 1'b1);
        make_tile_job(46, 8168, 100, 100, 0);
        run_full_job(46, 1'b1);

        // 68 CTU rows, and 65 rows with a bottom edge inside the last CTU, in narrow tiles
        make_tile_job(47, 200, 4352, 1, 1);
        run_full_job(47, 1'b1);
        make_tile_job(48, 8192, 4352, 0, 1);
        run_full_job(48, 1'b1);
        make_tile_job(49, 4200, 4136, 65, 0);
        run_full_job(49, 1'b1);

        // Random tiles under back-pressure and write errors, then aborts inside tiles
        for (int n = 0; n < 6; n++) begin
          int w;
          int h;
          int cols;
          int first;
          int count;
          w = 8 * $urandom_range(1, 1024);
          h = 8 * $urandom_range(1, 24);
          cols = (w + 63) / 64;
          first = $urandom_range(0, cols - 1);
          count = $urandom_range(1, (cols - first > 45) ? 45 : cols - first);
          if (count == cols - first && $urandom_range(0, 1)) count = 0;
          ready_pct = $urandom_range(40, 100);
          aw_ready_pct = $urandom_range(20, 100);
          w_ready_pct = $urandom_range(20, 100);
          b_delay_max = $urandom_range(1, 300);
          err_pct = $urandom_range(0, 30);
          make_tile_job(50 + n, w, h, first, count);
          run_full_job(50 + n, 1'b1);
        end
        err_pct = 0;
        for (int n = 0; n < 4; n++) begin
          ready_pct   = $urandom_range(40, 100);
          b_delay_max = $urandom_range(1, 200);
          make_tile_job(60 + 2 * n, 7680, 128, 60 * (n % 2), 60 * (1 - n % 2));
          run_aborted_job(60 + 2 * n, n, 1'b1);
          make_tile_job(61 + 2 * n, 4160, 64, 1 + (40 * n) % 65, 0);
          run_full_job(61 + 2 * n, 1'b1);
        end
      end
      default: $error("tb_out: unknown scenario %s", scenario);
    endcase

    $display("tb_out %s %s: %0d checks, %0d errors, %0d cycles", Large ? "large" : "small",
             scenario, checks, errors, cycle);
    if (errors != 0) $error("tb_out: FAILED");
    $finish;
  end

  initial begin
    #100ms;
    $error("tb_out: timeout");
    $finish;
  end

  // Keep the watchdog below every other process. Each process draws its random seed in source
  // order, so a process placed earlier would change the stimulus of every seed in the list.
  always @(posedge clk) begin
    if (!rst_n || !job_open || job_start || abort || res_release != '0 || job_end) begin
      ctu_quiet <= 0;
    end else begin
      ctu_quiet <= ctu_quiet + 1;
      if (ctu_quiet + 1 > ctu_quiet_max) ctu_quiet_max <= ctu_quiet + 1;
      if (ctu_quiet + 1 > ctu_limit) begin
        $error("tb_out: no CTU released for %0d cycles, %0d of %0d CTUs done", ctu_limit,
               released, ctus);
        $finish;
      end
    end
  end

endmodule
