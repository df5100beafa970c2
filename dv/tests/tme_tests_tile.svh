// Tiles: tile scan, tile edges inside the picture, wide and tall pictures, validation, errors

// Another job on the picture and buffers of a first one, with its own tile and tag. The field
// out is shared, so each job leaves the other tiles' blocks as they were.
function tme_job tile_of(tme_job picture, int unsigned first, int unsigned count);
  tme_job job = new();
  job.width = picture.width;
  job.height = picture.height;
  job.bit10 = picture.bit10;
  job.num_refs = picture.num_refs;
  job.temporal = picture.temporal;
  job.refine = picture.refine;
  job.amp = picture.amp;
  job.bi = picture.bi;
  job.metric = picture.metric;
  job.clip = picture.clip;
  job.program_index = picture.program_index;
  job.range_x = picture.range_x;
  job.range_y = picture.range_y;
  job.budget = picture.budget;
  job.src_base = picture.src_base;
  job.src_stride = picture.src_stride;
  job.ref_base = picture.ref_base;
  job.ref_stride = picture.ref_stride;
  job.qp_base = picture.qp_base;
  job.qp_stride = picture.qp_stride;
  job.fin_base = picture.fin_base;
  job.fin_stride = picture.fin_stride;
  job.fout_base = picture.fout_base;
  job.fout_stride = picture.fout_stride;
  job.tscale = picture.tscale;
  job.tag = next_tag++;
  job.tile_first = first;
  job.tile_cols = count;
  job.field_shared = 1;
  return job;
endfunction

// Textured reference and a source moved so that the true MV of every block lies at a range
// edge: CTU columns alternate between the right edge (RX-1) and the left edge (-RX), so next
// to every tile edge one side reaches into the other tile's strips
function void fill_range_edges(tme_job job, int unsigned noise = 1);
  int dx[];
  int dy[];
  int unsigned blocks = job.block_cols() * job.block_rows();
  dx = new[blocks];
  dy = new[blocks];
  foreach (dx[i]) begin
    int unsigned cx = (i % job.block_cols()) / 4;
    dx[i] = cx % 2 ? -int'(job.range_x) : int'(job.range_x) - 1;
    dy[i] = (i / job.block_cols()) % 3 - 1;
  end
  content.fill_texture(job.ref_base[0], job.ref_stride[0], job.bps(), job.width, job.height);
  content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0], job.bps(),
                     job.width, job.height, dx, dy, noise);
  content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 22, 34);
endfunction

// A budget above what the range-edge program needs, so that the drain bound is a close one
localparam int unsigned EdgeBudget = TbCfg.Lanes == 2 ? 4000 : 12000;

// Windows at both edges of the range, then the prior best
function tme_program program_range_edges();
  tme_program p;
  int unsigned reach = TbCfg.RangeX - 4;
  p.push_back(step(SrcZero, 1, 4, 2, 0, reach, 0));
  p.push_back(step(SrcZero, 1, 4, 2, 0, -int'(reach), 0));
  p.push_back(step(SrcPrior, 1, 1, 1, 0, 0, 0, 1));
  return p;
endfunction

// Records whose Q0 32x32 PU ends at a range edge, to show that the content did its job
function int unsigned edge_hits(tme_job job);
  int unsigned hits = 0;
  foreach (job.records[r]) begin
    entry_fields_t e = decode_entry(job.records[r].beats[3+TbCfg.PusPerD]);
    if (e.valid && (e.mv_x >= 4 * (int'(job.range_x) - 2) || e.mv_x <= -4 * (int'(job.range_x) - 1)))
      hits++;
  end
  return hits;
endfunction

// Tiles at the left, middle and right of one picture and a one-column tile, with best MVs at
// the range edges
task test_tile_edges();
  tme_job picture;
  tme_job tiles[$];
  bit large_build = TbCfg.Lanes == 2;
  write_lambda_table();
  write_program(0, program_range_edges());
  picture = new_job(large_build ? 1280 : 640, 128);
  picture.refine = large_build || refine_jobs;
  picture.budget = EdgeBudget;
  fill_range_edges(picture);
  if (large_build) begin
    tiles.push_back(tile_of(picture, 0, 6));
    tiles.push_back(tile_of(picture, 6, 8));
    tiles.push_back(tile_of(picture, 14, 0));
    tiles.push_back(tile_of(picture, 9, 1));
  end else begin
    tiles.push_back(tile_of(picture, 0, 4));
    tiles.push_back(tile_of(picture, 4, 3));
    tiles.push_back(tile_of(picture, 7, 0));
    tiles.push_back(tile_of(picture, 5, 1));
  end
  run_tiles(tiles, 1);
endtask

// Jobs on tiles of one picture, one after another, each with its range-edge hits reported; the
// first one's shadow registers are read while it runs
task run_tiles(tme_job tiles[$], bit read_shadow = 0);
  logic [31:0] data;
  foreach (tiles[i]) begin
    push_job(tiles[i]);
    if (i == 0 && read_shadow) begin
      do apb_read(RegStatus, data); while (!data[0]);
      apb_read_check(RegShadow + 'h48, tiles[i].tile_word());
      apb_read_check(RegShadow + 'h00, tiles[i].size_word());
    end
    finish_job(tiles[i]);
    $display("tile %0d+%0d: %0d of %0d records with Q0's best MV at a range edge",
             tiles[i].tile_first, tiles[i].tile_count(), edge_hits(tiles[i]), tiles[i].ctus());
    if (edge_hits(tiles[i]) == 0) tb_fail("no best MV at a range edge");
  end
endtask

// A one-column tile inside the picture, every lane and feature, with the true MVs at the left
// and then the right range edge
task test_tile_one_column();
  write_lambda_table();
  write_program(0, program_range_edges());
  for (int n = 0; n < 2; n++) begin
    tme_job job = new_job(576, 128, 0, TbCfg.SampleBits == 10);
    int dx[];
    int dy[];
    job.tile_first = 4;
    job.tile_cols = 1;
    job.refine = 1;
    job.budget = EdgeBudget;
    job.amp = TbCfg.Amp;
    dx = new[job.block_cols() * job.block_rows()];
    dy = new[job.block_cols() * job.block_rows()];
    foreach (dx[i]) begin
      dx[i] = n ? int'(job.range_x) - 1 : -int'(job.range_x);
      dy[i] = n ? 1 : -1;
    end
    content.fill_texture(job.ref_base[0], job.ref_stride[0], job.bps(), job.width, job.height);
    content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0], job.bps(),
                       job.width, job.height, dx, dy, 1);
    content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 24, 30);
    if (TbCfg.Lanes == 2) begin
      add_second_reference(job, 3);
      job.bi = 1;
    end
    run_job(job);
    if (edge_hits(job) == 0) tb_fail("no best MV at a range edge");
  end
endtask

// Predictors that would cross a tile edge: the left CTU in the other tile, D's above-right
// entry past the tile's last column, and temporal entries everywhere. A second frame reads the
// field that the first frame's tiles wrote together.
task test_tile_predictors();
  tme_program starts;
  tme_job frame[2];
  int unsigned split = 3;
  write_lambda_table();
  starts.push_back(step(SrcSpatial, 2, 2, 2, 0));
  starts.push_back(step(SrcMvp, 2, 2, 2, 0, 1, 1));
  starts.push_back(step(SrcTemporal, 1, 1, 1, 0));
  starts.push_back(step(SrcPrior, 1, 1, 1, 0, 0, 0, 1));
  write_program(0, starts);
  for (int f = 0; f < 2; f++) begin
    tme_job tiles[3];
    frame[f] = new_job(512, 192);
    frame[f].temporal = 1;
    frame[f].tscale[0] = f ? 256 : 320;
    if (f == 0) begin
      frame[f].fin_base = layout.alloc("field in", frame[f].block_rows() * frame[f].fin_stride);
      for (int unsigned by = 0; by < frame[f].block_rows(); by++) begin
        for (int unsigned bx = 0; bx < frame[f].block_cols(); bx++) begin
          int unsigned addr = frame[f].fin_base + by * frame[f].fin_stride + 16 * bx;
          int vx = 4 * (int'(bx) - 16) + 1;
          int vy = 4 * (int'(by % 5) - 2) - 2;
          tb_mem_write64(addr, {16'(-vy), 16'(-vx), 16'(vy), 16'(vx)});
          tb_mem_write64(addr + 8, bx % 7 == 3 ? 64'h0 : 64'h3);
        end
      end
    end else begin
      frame[f].fin_base = frame[0].fout_base;
      frame[f].fin_stride = frame[0].fout_stride;
    end
    fill_moving(frame[f], 20, 3);
    if (TbCfg.Lanes == 2) add_second_reference(frame[f], 8);
    // The same split in both frames, with a one-column tile inside the picture, where D has no
    // left neighbour and its above entry stops at the tile's last column. The first frame's
    // tiles write one field in turn, and the second frame's tiles are queued together, each
    // with a field of its own.
    tiles[0] = tile_of(frame[f], 0, split);
    tiles[1] = tile_of(frame[f], split, 1);
    tiles[2] = tile_of(frame[f], split + 1, 0);
    if (f == 0) begin
      foreach (tiles[i]) run_job(tiles[i]);
    end else begin
      foreach (tiles[i]) begin
        tiles[i].field_shared = 0;
        tiles[i].fout_base = layout.alloc($sformatf("field out %0d", tiles[i].tag),
                                          tiles[i].block_rows() * tiles[i].fout_stride, 1);
        push_job(tiles[i]);
      end
      foreach (tiles[i]) finish_job(tiles[i]);
    end
  end
endtask

// A narrow picture of 68 CTU rows, as a one-column tile at the picture's right edge, after a
// whole-picture job of the same height, which needs no tile
task test_tile_rows68();
  tme_job job;
  setup_tables();
  job = new_job(64, MaxHeight);
  fill_moving(job, 6);
  run_job(job);

  job = new_job(128, MaxHeight);
  job.tile_first = 1;
  job.temporal = 1;
  job.fin_base = layout.alloc("field in", job.block_rows() * job.fin_stride);
  for (int unsigned a = 0; a < job.block_rows() * job.fin_stride; a += 16) begin
    int vx = int'(a / 16 % 29) - 14;
    int vy = int'(a / 16 % 37) - 18;
    tb_mem_write64(job.fin_base + a, {32'h0, 16'(vy), 16'(vx)});
    tb_mem_write64(job.fin_base + a + 8, 64'h1);
  end
  fill_moving(job, 6);
  run_job(job);
  if (job.records.size() > 0) begin
    header_t h = job.records[job.records.size()-1].header;
    if (h.cy != MaxCtuRows - 1 || h.cx != 1 || !h.last_pic)
      tb_fail($sformatf("last record at (%0d,%0d) last %0b", h.cx, h.cy, h.last_pic));
  end
endtask

// Pictures wider than 4096: rejected for their size without a tile, searched with one. Both
// tiles of a 7680-wide picture see best MVs at the range edges next to their shared edge, and
// the right tile of an 8192-wide picture reaches CTU column 127.
task test_tile_wide();
  tme_job job;
  tme_job picture;
  tme_job tiles[$];
  write_lambda_table();
  write_program(0, program_range_edges());
  job = new_job(MaxWidth, 64);
  job.expect_reject = 1;
  job.expect_reason = RejSize;
  push_job(job);
  finish_job(job);

  job = new_job(4104, 64);
  job.expect_reject = 1;
  job.expect_reason = RejSize;
  push_job(job);
  finish_job(job);

  picture = new_job(7680, 128);
  picture.refine = 1;
  picture.budget = EdgeBudget;
  fill_range_edges(picture);
  tiles.push_back(tile_of(picture, 0, 60));
  tiles.push_back(tile_of(picture, 60, 0));
  run_tiles(tiles);

  write_program(0, program_small());
  job = new_job(MaxWidth, 64);
  job.tile_first = MaxTileCtuCols;
  fill_moving(job, 16);
  run_job(job);
endtask

// Every tile reason, the size reason of a wide picture without a tile, and the order of the
// checks, each followed by nothing; then valid tiles of one column and of the whole picture
task test_tile_reject();
  tme_job job;
  logic [31:0] status;
  int unsigned widths[15] = '{
      4160, MaxWidth + 8, 128, 128, 128, 128, 4160, MaxWidth, MaxWidth, MaxWidth, 128, 128, 128,
      128, 4160
  };
  int unsigned firsts[15] = '{0, 0, 2, 127, 1, 0, 0, 63, 0, 0, 2, 3, 1, 0, 1};
  int unsigned counts[15] = '{0, 64, 0, 1, 2, 255, 65, 0, 128, 129, 0, 5, 1, 2, 0};
  int unsigned reasons[15] = '{
      RejSize,
      RejSize,
      RejTileEmpty,
      RejTileEmpty,
      RejTilePast,
      RejTilePast,
      RejTileWide,
      RejTileWide,
      RejTileWide,
      RejTilePast,
      RejMetric,
      RejBudget,
      RejNone,
      RejNone,
      RejNone
  };
  setup_tables();
  foreach (widths[n]) begin
    // The wide accepted job costs a row of 64 CTUs, which the small build leaves out
    if (widths[n] > 128 && reasons[n] == RejNone && TbCfg.Lanes != 2) continue;
    job = new_job(widths[n], 64);
    job.tile_first = firsts[n];
    job.tile_cols = counts[n];
    job.metric = reasons[n] == RejMetric ? 2 : 0;
    job.budget = reasons[n] == RejBudget ? 0 : 1000;
    job.expect_reason = reasons[n];
    job.expect_reject = reasons[n] != RejNone;
    if (!job.expect_reject) fill_moving(job);
    push_job(job);
    finish_job(job);
    if (job.expect_reject) begin
      apb_read(RegIntStatus, status);
      if (!status[IntRejected])
        tb_fail($sformatf("INT_STATUS.rejected not set for job %0d", job.tag));
      apb_write(RegIntStatus, 1 << IntRejected);
    end
  end
endtask

// Read errors in and beside a tile, then an abort of a tiled job and a tiled job after it
task test_tile_errors();
  tme_job picture;
  tme_job job;
  int unsigned reach = TbCfg.RangeX / StripCols + 1;
  int unsigned lo;
  setup_tables();
  picture = new_job(768, 192);
  picture.temporal = 1;
  picture.fin_base = layout.alloc("field in", picture.block_rows() * picture.fin_stride);
  fill_moving(picture, 10);

  // A strip left of the tile marks its first columns only, a strip right of it its last
  lo = picture.ref_base[0] + 70 * picture.ref_stride[0] + StripCols * (4 - reach) * picture.bps();
  add_read_error(lo, lo + 1);
  lo = picture.ref_base[0] + 150 * picture.ref_stride[0] + StripCols * (7 + reach) * picture.bps();
  add_read_error(lo, lo + 1);
  // A source row of CTU (5,1) and a field row of CTU (6,2)
  lo = picture.src_base + 100 * picture.src_stride + 5 * StripCols * picture.bps() + 7;
  add_read_error(lo, lo + 1);
  lo = picture.fin_base + 9 * picture.fin_stride + 16 * 25;
  add_read_error(lo, lo + 1);
  job = tile_of(picture, 4, 4);
  dram.error_log.delete();
  run_job(job);
  if (scoreboard.marked_records == 0) tb_fail("no CTU of the tile was marked");

  // The statistics are those of the tile's CTUs
  begin
    logic [31:0] info;
    apb_read(RegDoneInfo, info);
    if (info != {16'(tme_model_marked_count()), 16'(job.tag)}) begin
      tb_fail($sformatf("DONE_INFO 0x%08h, the model marks %0d CTUs of job %0d", info,
                        tme_model_marked_count(), job.tag));
    end
  end
  check_budget_info(job, "tiled job");
  check_error_capture(job, "tiled job");
  dram.error_ranges.delete();
  tme_model_error_clear();

  // Abort in mid-tile; the next tiled job runs whole
  dram_plain(300);
  job = tile_of(picture, 2, 5);
  begin
    tme_job next = tile_of(picture, 9, 0);
    int unsigned bursts;
    // The next job writes a field of its own, since the aborted one may still write the shared
    // field when the next one is pushed
    next.field_shared = 0;
    next.fout_base = layout.alloc("field out", next.block_rows() * next.fout_stride, 1);
    push_job(job);
    push_job(next);
    while (job.records.size() < 3) @(bench.tick);
    bursts = dram.outstanding;
    while (dram.outstanding <= bursts) begin
      bursts = dram.outstanding;
      @(bench.tick);
    end
    abort_write(job.tag);
    job.aborted = 1;
    wait_abort_done(job.tag, 1);
    $display("tiled job %0d aborted after %0d of %0d records", job.tag, job.records.size(),
             job.ctus());
    dram_plain(16);
    finish_job(next);
    if (job.records.size() == job.ctus()) tb_fail("the abort stopped no record");
  end
endtask

// Tile-row changes with the tile's edges inside the picture, at rising read latency. The large
// build's rings are too small for the change, so its first fetch of a tile row waits.
task test_tile_ring_wait();
  int unsigned latencies[4] = '{16, 64, 150, 260};
  write_lambda_table();
  write_program(0, program_range_edges());
  foreach (latencies[i]) begin
    tme_job job = new_job(640, 192, 0, TbCfg.SampleBits == 10 && i % 2 == 1);
    longint start;
    job.tile_first = 3;
    job.tile_cols = 4;
    job.refine = 1;
    job.budget = EdgeBudget;
    fill_range_edges(job);
    if (TbCfg.Lanes == 2 && i >= 2) add_second_reference(job, 2);
    dram_plain(latencies[i]);
    start = bench.cycle;
    run_job(job);
    $display("read latency %0d: %0d cycles for %0d CTUs", latencies[i], bench.cycle - start,
             job.ctus());
  end
endtask

// Tiles whose last column or row is partial: a picture of 584x136, whose last CTU column is 8
// samples wide and last CTU row 8 rows high, split into one-column tiles at both picture edges, a
// two-column tile and a wide tile inside it. A second frame reads the first frame's field.
task test_tile_partial_edges();
  tme_program starts;
  tme_job frame[2];
  write_lambda_table();
  starts.push_back(step(SrcSpatial, 2, 2, 2, 0));
  starts.push_back(step(SrcMvp, 2, 2, 2, 0, 1, 1));
  starts.push_back(step(SrcTemporal, 1, 1, 1, 0));
  starts.push_back(step(SrcPrior, 1, 1, 1, 0, 0, 0, 1));
  write_program(0, starts);
  for (int f = 0; f < 2; f++) begin
    tme_job tiles[4];
    frame[f] = new_job(584, 136);
    if (f == 1) begin
      frame[f].temporal = 1;
      frame[f].tscale[0] = 192;
      frame[f].fin_base = frame[0].fout_base;
      frame[f].fin_stride = frame[0].fout_stride;
    end
    fill_moving(frame[f], 20, 3);
    if (TbCfg.Lanes == 2) add_second_reference(frame[f], 8);
    tiles[0] = tile_of(frame[f], 0, 1);
    tiles[1] = tile_of(frame[f], 1, 2);
    tiles[2] = tile_of(frame[f], 3, 6);
    tiles[3] = tile_of(frame[f], 9, 0);
    foreach (tiles[i]) run_job(tiles[i]);
  end
endtask

// Refined lane-0 PUs whose refinement patch starts right of column 8191. A patch starts 4
// samples left of the PU's block at the integer best, and the refined MV is within 3 quarter
// samples of it, so we count from 5 samples left of the refined MV's integer part.
function int unsigned patches_past_8191(tme_job job);
  int unsigned hits = 0;
  foreach (job.records[r]) begin
    for (int unsigned p = 0; p < TbCfg.PusPerLane; p++) begin
      entry_fields_t e = decode_entry(job.records[r].beats[3+p]);
      int start = 64 * int'(job.records[r].header.cx) + int'(scoreboard.pu_table[p].x) +
          (e.mv_x >>> 2) - 5;
      if (e.refined && start > int'(MaxWidth) - 1) hits++;
    end
  end
  return hits;
endfunction

// The last CTU columns of the widest picture with every true MV at the right edge of the range,
// so that the last column refines against samples right of the picture only
task test_tile_right_edge();
  tme_job picture;
  tme_job tiles[$];
  int dx[];
  int dy[];
  write_lambda_table();
  write_program(0, program_range_edges());
  picture = new_job(MaxWidth, 128);
  picture.refine = 1;
  picture.amp = TbCfg.Amp;
  picture.budget = EdgeBudget;
  dx = new[picture.block_cols() * picture.block_rows()];
  dy = new[picture.block_cols() * picture.block_rows()];
  foreach (dx[i]) begin
    dx[i] = int'(picture.range_x) - 1;
    dy[i] = (i / picture.block_cols()) % 3 - 1;
  end
  content.fill_texture(picture.ref_base[0], picture.ref_stride[0], picture.bps(), picture.width,
                       picture.height);
  content.fill_moved(picture.src_base, picture.src_stride, picture.ref_base[0],
                     picture.ref_stride[0], picture.bps(), picture.width, picture.height, dx, dy,
                     1);
  content.fill_qp(picture.qp_base, picture.qp_stride, picture.ctu_cols(), picture.ctu_rows(), 22,
                  34);
  if (TbCfg.Lanes == 2) begin
    add_second_reference(picture, 3);
    picture.bi = 1;
  end

  tiles.push_back(tile_of(picture, MaxCtuCols - 3, 0));
  tiles.push_back(tile_of(picture, MaxCtuCols - 1, 1));
  foreach (tiles[i]) begin
    run_job(tiles[i]);
    $display("tile %0d+%0d: %0d refined PUs with their patch right of column %0d",
             tiles[i].tile_first, tiles[i].tile_count(), patches_past_8191(tiles[i]), MaxWidth - 1);
    if (patches_past_8191(tiles[i]) == 0) tb_fail("no refinement patch right of the picture");
  end
endtask
