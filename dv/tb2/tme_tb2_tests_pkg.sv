// Tests of tme_tile2, one task each
package tme_tb2_tests_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;
  import tme_tb_env_pkg::*;
  import tme_tb2_env_pkg::*;

  class tme_tile2_tests extends tme_tile2_env;
    `include "tme_tb2_tests_events.svh"

    task run(string name);
      env_start(name);
      case (name)
        "tile2_split": test_split();
        "tile2_frames": test_frames();
        "tile2_move_split": test_move_split();
        "tile2_error_abort": test_error_abort();
        "tile2_apb": begin
          test_apb();
          test_irq();
        end
        "tile2_abort_job_end": test_abort_job_end();
        "tile2_abort_ends_apart": test_abort_ends_apart();
        "tile2_events": test_events();
        default: tb_fail($sformatf("unknown test %s", name));
      endcase
      env_finish();
    endtask

    // Programs
    function tme_program program_small();
      return pictures.program_small();
    endfunction

    function tme_program program_temporal();
      tme_program steps;
      steps.push_back(step(SrcTemporal, 2, 6, 4, 0));
      steps.push_back(step(SrcMvp, 2, 4, 4, 0));
      steps.push_back(step(SrcPrior, 1, 2, 2, 0, 0, 0, 1));
      return steps;
    endfunction

    // Second reference made from the first by a global shift, on every job of the frame
    function void add_second_reference(tme_frame frame, int unsigned max_shift = 6);
      tme_job job = frame.jobs[0];
      int dx[];
      int dy[];
      int shift_x = rng.range(-int'(max_shift), int'(max_shift));
      int shift_y = rng.range(-int'(max_shift), int'(max_shift));
      int scale = rng.range(-512, 512);
      int unsigned base = layout.alloc(
          $sformatf("reference L1 %0d", job.tag), job.height * job.ref_stride[1]
      );
      dx = new[job.block_cols() * job.block_rows()];
      dy = new[job.block_cols() * job.block_rows()];
      foreach (dx[i]) begin
        dx[i] = shift_x;
        dy[i] = shift_y;
      end
      content.fill_moved(base, job.ref_stride[1], job.ref_base[0], job.ref_stride[0], job.bps(),
                         job.width, job.height, dx, dy, 1);
      foreach (frame.jobs[e]) begin
        frame.jobs[e].num_refs = 2;
        frame.jobs[e].ref_base[1] = base;
        frame.jobs[e].tscale[1] = scale;
      end
    endfunction

    function tme_frame moving_frame(int unsigned width, int unsigned height, int unsigned split,
                                    bit bit10 = 0, int unsigned max_mv = 12);
      tme_frame frame = new_frame(width, height, split, bit10);
      pictures.fill_moving(frame.jobs[0], max_mv, 2);
      clear_field(frame);
      return frame;
    endfunction

    task run_frame(tme_frame frame);
      push_frame(frame);
      finish_frame(frame);
    endtask

    // Both engines on the two tiles of one picture: a picture wider than one engine may take,
    // two CTU rows of a narrow one at 10 bits with two references and refinement, split off
    // centre, and best MVs at the range edges on both sides of the split
    task test_split();
      tme_frame frame;
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e, 64);
      frame = moving_frame(4608, 64, 40, 0, 16);
      run_frame(frame);

      frame = moving_frame(640, 128, 3, 1, 12);
      add_second_reference(frame);
      foreach (frame.jobs[e]) frame.jobs[e].refine = 1;
      run_frame(frame);

      setup_tables(program_temporal());
      frame = range_edge_frame(640, 128, 5);
      run_frame(frame);
      check_range_edges(frame);
    endtask

    // The frame must put refined 16x16 MVs within a sample of the range edge beside the split
    function void check_range_edges(tme_frame frame);
      int unsigned hits[Engines];
      int limit = 4 * int'(TbCfg.RangeX);
      foreach (frame.jobs[e]) begin
        hits[e] = 0;
        foreach (frame.jobs[e].records[r]) begin
          header_t h = frame.jobs[e].records[r].header;
          if (h.cx != (e == 0 ? frame.split - 1 : frame.split)) continue;
          for (int unsigned b = 0; b < 16; b++) begin
            entry_fields_t entry = decode_entry(
                frame.jobs[e].records[r].beats[3+pu16_index(b%4, b/4)]
            );
            if (e == 0 ? entry.mv_x > limit - 8 : entry.mv_x < 4 - limit) hits[e]++;
          end
        end
      end
      $display("range edges: %0d and %0d 16x16 MVs within a sample of the edge beside the split",
               hits[0], hits[1]);
      if (hits[0] == 0 || hits[1] == 0) tb_fail("no best MV at the range edge beside the split");
    endfunction

    // The last CTU column left of the split moves by the right range edge and the first one
    // right of it by the left edge, and the field in starts the search there, so refinement
    // reads the strips beyond each tile edge
    function tme_frame range_edge_frame(int unsigned width, int unsigned height,
                                        int unsigned split);
      tme_frame frame = new_frame(width, height, split);
      tme_job job = frame.jobs[0];
      int unsigned field_in;
      int dx[];
      int dy[];
      dx = new[job.block_cols() * job.block_rows()];
      dy = new[job.block_cols() * job.block_rows()];
      foreach (dx[i]) begin
        int unsigned column = (i % job.block_cols()) / 4;
        dx[i] = column == split - 1 ? int'(TbCfg.RangeX) - 1 :
            column == split ? -int'(TbCfg.RangeX) : rng.range(-8, 8);
        dy[i] = rng.range(-4, 4);
      end
      content.fill_texture(job.ref_base[0], job.ref_stride[0], job.bps(), width, height);
      content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0],
                         job.bps(), width, height, dx, dy, 1);
      content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 22, 30);
      field_in =
          layout.alloc($sformatf("field in %0d", job.tag), job.block_rows() * job.fout_stride);
      for (int unsigned by = 0; by < job.block_rows(); by++) begin
        for (int unsigned bx = 0; bx < job.block_cols(); bx++) begin
          int unsigned addr = field_in + by * job.fout_stride + 16 * bx;
          int unsigned b = by * job.block_cols() + bx;
          tb_mem_write64(addr, {32'h0, 16'(4 * dy[b]), 16'(4 * dx[b])});
          tb_mem_write64(addr + 8, 64'h1);
        end
      end
      foreach (frame.jobs[e]) begin
        frame.jobs[e].temporal = 1;
        frame.jobs[e].refine = 1;
        frame.jobs[e].fin_base = field_in;
        frame.jobs[e].fin_stride = job.fout_stride;
      end
      clear_field(frame);
      return frame;
    endfunction

    // Three frames with one split, each taking the previous frame's field, pushed at once, so
    // that an engine may run ahead of the other by a frame. Engine 1's sink holds back, which
    // the drain bound does not cover.
    task test_frames();
      tme_frame frames[3];
      setup_tables(program_temporal());
      dram_plain(0, 40);
      dram_plain(1, 24);
      engines[1].sink.ready_pct = 60;
      foreach (frames[f]) begin
        frames[f] = moving_frame(640, 128, 6, 0, 10);
        if (f > 0) take_field(frames[f], frames[f-1]);
      end
      foreach (frames[f]) push_frame(frames[f]);
      foreach (frames[f]) finish_frame(frames[f]);
      engines[1].sink.ready_pct = 100;
    endtask

    // The split moves twice, each time after both engines reported the earlier frame done, and
    // each frame takes the previous frame's field
    task test_move_split();
      tme_frame frames[3];
      int unsigned splits[3] = '{4, 7, 2};
      setup_tables(program_temporal());
      foreach (engines[e]) dram_plain(e, 48);
      foreach (frames[f]) begin
        frames[f] = moving_frame(640, 128, splits[f], 0, 10);
        if (f > 0) take_field(frames[f], frames[f-1]);
        run_frame(frames[f]);
      end
    endtask

    // A read error in engine 0's memory, then an abort of engine 1, while the other engine
    // runs on and finishes exactly as the model says
    task test_error_abort();
      tme_frame frame;
      tme_job job;
      int unsigned lo;
      int unsigned marked[Engines];
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e, 32);

      // One bad row of L0 strip 1, which only engine 0 reads
      frame = moving_frame(640, 128, 5);
      job = frame.jobs[0];
      lo = job.ref_base[0] + 100 * job.ref_stride[0] + 64 * job.bps();
      engines[0].dram.error_ranges.push_back('{lo, lo + 64 * job.bps(), AxiRespSlverr});
      run_frame(frame);
      foreach (frame.jobs[e]) begin
        marked[e] = 0;
        foreach (frame.jobs[e].records[r]) marked[e] += frame.jobs[e].records[r].header.marked;
      end
      $display("read error in engine 0: %0d and %0d CTUs marked", marked[0], marked[1]);
      if (marked[0] == 0) tb_fail("the read error of engine 0 marked none of its CTUs");
      if (marked[1] != 0) tb_fail("the read error of engine 0 marked CTUs of engine 1");
      engines[0].dram.error_ranges.delete();

      // Engine 1 is aborted in mid-picture
      dram_plain(1, 150);
      frame = moving_frame(640, 128, 5);
      push_frame(frame);
      while (frame.jobs[1].records.size() < 2) @(bench.tick);
      abort_write(1, frame.jobs[1].tag);
      frame.jobs[1].aborted = 1;
      wait_abort_done(1, frame.jobs[1].tag, 1);
      finish_frame(frame);
      $display("engine 1 aborted after %0d of %0d records, engine 0 sent %0d of %0d",
               frame.jobs[1].records.size(), frame.jobs[1].ctus(), frame.jobs[0].records.size(),
               frame.jobs[0].ctus());
      if (frame.jobs[1].records.size() == frame.jobs[1].ctus())
        tb_fail("the abort stopped no record");

      // Both whole again
      dram_plain(1, 32);
      run_frame(moving_frame(640, 128, 5));
    endtask

    task abort_write(int unsigned engine, int unsigned tag, bit expect_err = 0);
      apb_write(engine, RegAbort, tag, expect_err);
    endtask

    task wait_abort_done(int unsigned engine, int unsigned tag, bit stopped);
      logic [31:0] status;
      logic [31:0] info;
      do begin
        repeat (10) @(bench.tick);
        apb_read(engine, RegIntStatus, status);
      end while (!status[IntAbortDone]);
      apb_read(engine, RegAbortInfo, info);
      if (info[15:0] != tag || info[16] != stopped) begin
        tb_fail($sformatf(
                "%s ABORT_INFO 0x%08h, expected tag %0d stopped %0b",
                engines[engine].name,
                info,
                tag,
                stopped
                ));
      end
      apb_write(engine, RegIntStatus, 1 << IntAbortDone);
    endtask

    // Both windows: the first access after reset, identity, staging registers that reach only
    // their engine, read-only and unmapped addresses, and tables that only the busy engine
    // refuses
    task test_apb();
      logic [31:0] data;
      logic [31:0] build;
      bit slverr;
      tme_frame frame;
      build = {
        8'(TbCfg.SadDim),
        8'(TbCfg.RangeY),
        8'(TbCfg.RangeX),
        3'b000,
        TbCfg.SampleBits == 10,
        TbCfg.Bi,
        TbCfg.Amp,
        2'(TbCfg.Lanes)
      };

      // First cycle after reset, a read and a write in each window
      for (int n = 0; n < 4; n++) begin
        int unsigned engine = n % 2;
        bench.rst_n = 1'b0;
        foreach (engines[e]) engines[e].forget_registers();
        repeat (3) @(bench.tick);
        bench.rst_n = 1'b1;
        if (n < 2) begin
          apb_access(engine, 0, RegId, '0, data, slverr);
          if (data != IdValue || slverr) begin
            tb_fail($sformatf(
                    "%s: first read after reset gave 0x%08h, PSLVERR %0b",
                    engines[engine].name,
                    data,
                    slverr
                    ));
          end
        end else begin
          apb_write(engine, RegJobBudget, 32'h1234 + n);
          apb_read_check(engine, RegJobBudget, 32'h1234 + n);
          apb_read_check(1 - engine, RegJobBudget, 0);
        end
      end

      // Identity and reset values in both windows
      foreach (engines[e]) begin
        apb_read_check(e, RegId, IdValue);
        apb_read_check(e, RegBuild, build);
        apb_read_check(e, RegStatus, 0);
        apb_read_check(e, RegJobTile, 0);
        apb_read_check(e, RegShadow + RegJobTile - RegJobSize, 0);
      end

      // A staging write reaches only its engine
      apb_write(0, RegJobBudget, 32'h0001_1111);
      apb_write(1, RegJobBudget, 32'h0002_2222);
      apb_read_check(0, RegJobBudget, 32'h0001_1111);
      apb_read_check(1, RegJobBudget, 32'h0002_2222);
      apb_write(1, RegJobTile, 32'hFFFF_FFFF);
      apb_read_check(1, RegJobTile, 32'h00FF_007F);
      apb_read_check(0, RegJobTile, 0);
      apb_write(0, RegJobTile, 32'h0012_0034);
      apb_read_check(0, RegJobTile, 32'h0012_0034);
      apb_read_check(1, RegJobTile, 32'h00FF_007F);
      apb_write(0, RegIntEnable, 32'h7F);
      apb_read_check(1, RegIntEnable, 0);
      apb_write(0, RegIntEnable, 0);

      // Read-only, write-only and unmapped addresses, in both windows
      foreach (engines[e]) begin
        apb_write(e, RegId, 32'h0, 1);
        apb_write(e, RegStatus, 32'h0, 1);
        apb_write(e, RegShadow, 32'h1, 1);
        apb_write(e, RegShadow + RegJobTile - RegJobSize, 32'h1, 1);
        apb_read_check(e, RegId, IdValue);
        apb_read_check(e, RegPush, 0);
        apb_read_check(e, RegAbort, 0);
        apb_write(e, 'h038, 32'h1, 1);
        apb_read(e, 'h038, data, 1);
        if (data != 0) tb_fail($sformatf("%s: unmapped read gave 0x%08h", engines[e].name, data));
        apb_write(e, 'h08C, 32'h1, 1);
        apb_read(e, 'h08C, data, 1);
        apb_read(e, 'h10C, data, 1);
        apb_read(e, 'h2D0, data, 1);
      end
      apb_read_check(0, RegJobBudget, 32'h0001_1111);
      apb_read_check(1, RegJobBudget, 32'h0002_2222);

      // A push starts only its engine, and only the busy engine refuses a table write
      reset_block(4);
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e, 150);
      frame = moving_frame(512, 128, 3);
      push_job(1, frame.jobs[1]);
      wait_busy(1);
      apb_read_check(1, RegStatus, {16'(frame.jobs[1].tag), 16'h0001}, 32'hFFFF_0001);
      apb_read_check(0, RegStatus, 0);
      apb_read_check(1, RegShadow + RegJobTile - RegJobSize, frame.jobs[1].tile_word());
      apb_read_check(0, RegShadow + RegJobTile - RegJobSize, 0);
      apb_write(1, RegLambda + 4 * 30, 32'h77, 1);
      apb_write(0, RegLambda + 4 * 30, 32'h99);
      apb_read_check(1, RegLambda + 4 * 30, default_lambda(30));
      apb_read_check(0, RegLambda + 4 * 30, 32'h99);
      apb_write(0, RegLambda + 4 * 30, default_lambda(30));
      if (engines[0].sink.records_received != 0)
        tb_fail("engine 0 sent a record of engine 1's job");
      finish_job(1, frame.jobs[1], frame);
      if (engines[0].sink.records_received != 0)
        tb_fail("engine 0 sent a record of engine 1's job");
      push_job(0, frame.jobs[0]);
      wait_busy(0);
      apb_read_check(1, RegStatus, 0);
      apb_write(1, RegLambda + 4 * 30, default_lambda(30));
      finish_job(0, frame.jobs[0], frame);
      check_frame_field(frame);
    endtask

    // An idle engine starts a pushed job once it is validated, a few cycles after the push. We
    // stop the test if STATUS.busy is still low 1,000 cycles later, because a job that went to
    // the wrong engine would otherwise keep the poll going until the watchdog.
    task wait_busy(int unsigned engine);
      logic [31:0] data;
      longint start = bench.cycle;
      do begin
        apb_read(engine, RegStatus, data);
        if (!data[0] && bench.cycle - start > 1000) begin
          $fatal(1, "%s not busy 1000 cycles after its push, test %s", engines[engine].name,
                 test_name);
        end
      end while (!data[0]);
    endtask

    // The interrupt is the level OR of both engines' interrupts, and each engine's status is
    // cleared in its own window
    task test_irq();
      tme_frame frame;
      reset_block(4);
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e, 32);
      foreach (engines[e]) apb_write(e, RegIntEnable, 1 << IntDone);
      frame = moving_frame(256, 64, 2);

      // Engine 0 alone
      push_job(0, frame.jobs[0]);
      finish_job(0, frame.jobs[0], frame);
      check_irq(1, "engine 0's job done");
      apb_read_check(0, RegIntStatus, 1 << IntDone, 1 << IntDone);
      apb_read_check(1, RegIntStatus, 0);
      repeat (100) @(bench.tick);
      check_irq(1, "100 cycles after engine 0's job done");

      // Engine 1 too, then each cleared in its own window
      push_job(1, frame.jobs[1]);
      finish_job(1, frame.jobs[1], frame);
      check_frame_field(frame);
      apb_read_check(1, RegIntStatus, 1 << IntDone, 1 << IntDone);
      apb_write(0, RegIntStatus, 1 << IntDone);
      apb_read_check(0, RegIntStatus, 0);
      check_irq(1, "engine 0 cleared, engine 1's job done");
      apb_write(1, RegIntStatus, 1 << IntDone);
      check_irq(0, "both cleared");

      // Engine 1's abort-done, masked and unmasked in its own window
      abort_write(1, 77);
      repeat (10) @(bench.tick);
      check_irq(0, "abort-done of engine 1 not enabled");
      apb_write(1, RegIntEnable, 1 << IntAbortDone);
      check_irq(1, "abort-done of engine 1 enabled");
      apb_write(0, RegIntEnable, 0);
      check_irq(1, "engine 0's interrupts disabled, engine 1's abort-done enabled");
      apb_write(1, RegIntStatus, 1 << IntAbortDone);
      check_irq(0, "abort-done of engine 1 cleared");

      // Engine 0's abort-done with engine 1's enabled but clear
      apb_write(0, RegIntEnable, 1 << IntAbortDone);
      abort_write(0, 78);
      repeat (10) @(bench.tick);
      check_irq(1, "abort-done of engine 0");
      apb_read_check(1, RegIntStatus, 0);
      apb_write(0, RegIntStatus, 1 << IntAbortDone);
      check_irq(0, "abort-done of engine 0 cleared");
    endtask

    // Hold the last record beat and the last B of a one-CTU tile until both wait at the ports
    task hold_job_end(int unsigned engine, tme_job job);
      tme_engine target = engines[engine];
      target.sink.hold_beat = TbCfg.RecordBeats - 1;
      target.sink.release_cycle = 0;
      target.sink.held_cycle = 0;
      target.dram.b_hold_index = target.dram.b_cycles.size() + job.block_rows() - 1;
      target.dram.b_release_cycle = 0;
      target.dram.b_held_cycle = 0;
    endtask

    task release_job_end(int unsigned engine);
      engines[engine].sink.hold_beat = -1;
      engines[engine].dram.b_hold_index = -1;
    endtask

    // An ABORT write to one engine whose access phase completes offset edges after the edge E
    // that takes both the last record beat and the last B of its one-CTU tile. The other engine
    // runs the other tile and must not see the abort.
    task abort_at_end(int unsigned engine, int offset);
      tme_frame frame = moving_frame(128, 64, 1);
      tme_job job = frame.jobs[engine];
      tme_engine target = engines[engine];
      int unsigned other = 1 - engine;
      logic [31:0] status;
      logic [31:0] data;
      logic [31:0] done_before;
      logic [31:0] cycles_before;
      logic [31:0] other_abort;
      longint idle_cycle;
      longint busy_cycle;
      longint end_cycle;
      longint abort_cycle;
      int unsigned last_b;
      bit stops = offset < 0;
      string name = $sformatf("%s, abort at E%s%0d", target.name, offset < 0 ? "" : "+", offset);

      foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
      apb_write(engine, RegIntEnable, (1 << IntDone) | (1 << IntAbortDone));
      apb_read(engine, RegDoneInfo, done_before);
      apb_read(engine, RegCycles, cycles_before);
      apb_read(other, RegAbortInfo, other_abort);

      // The last beat and the last B of the engine's tile wait until E
      hold_job_end(engine, job);
      last_b = target.dram.b_hold_index;
      push_job(other, frame.jobs[other]);
      push_job(engine, job);
      idle_cycle = access_cycle;
      do begin
        apb_read(engine, RegStatus, status);
        if (!status[0]) idle_cycle = access_cycle;
      end while (!status[0]);
      busy_cycle = access_cycle;
      while (target.sink.held_cycle == 0 || target.dram.b_held_cycle == 0) @(bench.tick);
      end_cycle = bench.cycle + 6 + (stops ? -offset : 0);
      target.sink.release_cycle = end_cycle;
      target.dram.b_release_cycle = end_cycle;
      while (bench.cycle + 3 < end_cycle + offset) @(bench.tick);
      abort_write(engine, job.tag);
      abort_cycle = access_cycle;

      if (!stops) begin
        // The read completes four edges after the write, as a read can return a register as it
        // was when its access phase began
        @(bench.tick);
        apb_read(engine, RegIntStatus, status);
        if (status[6:0] != ((1 << IntDone) | (1 << IntAbortDone))) begin
          tb_fail($sformatf("%s: INT_STATUS 0x%08h read at E+%0d, expected done and abort-done",
                            name, status, access_cycle - end_cycle));
        end
        apb_read_check(engine, RegAbortInfo, {16'h0, 16'(job.tag)});
      end

      // The edges at the ports
      while (job.records.size() == 0 || target.dram.b_cycles.size() <= last_b) @(bench.tick);
      release_job_end(engine);
      if (job.records[0].last_cycle != end_cycle || target.dram.b_cycles[last_b] != end_cycle ||
          abort_cycle != end_cycle + offset) begin
        tb_fail($sformatf(
                "%s: last beat on edge %0d, last B on %0d and ABORT on %0d, meant %0d and %0d",
                name,
                job.records[0].last_cycle,
                target.dram.b_cycles[last_b],
                abort_cycle,
                end_cycle,
                end_cycle + offset
                ));
      end

      if (stops) begin
        job.aborted = 1;
        wait_abort_done(engine, job.tag, 1);
        apb_read(engine, RegIntStatus, status);
        if (status[IntDone]) tb_fail($sformatf("%s: done raised for an aborted job", name));
        apb_read_check(engine, RegDoneInfo, done_before);
        apb_read_check(engine, RegCycles, cycles_before);
      end else begin
        apb_read(engine, RegDoneInfo, data);
        if (data[15:0] != job.tag) begin
          tb_fail($sformatf("%s: DONE_INFO 0x%08h does not name job %0d", name, data, job.tag));
          job.aborted = 1;
        end
        apb_read(engine, RegCycles, data);
        if (data < end_cycle - busy_cycle + 1 || data > end_cycle + 3 - idle_cycle) begin
          tb_fail($sformatf("%s: CYCLES %0d, the ports give %0d to %0d", name, data,
                            end_cycle - busy_cycle + 1, end_cycle + 3 - idle_cycle));
        end
        wait_abort_done(engine, job.tag, 0);
      end
      finish_frame(frame);
      apb_read_check(engine, RegStatus, 0);

      // The other engine saw nothing of it
      apb_read_check(other, RegAbortInfo, other_abort);
      apb_read_check(other, RegIntStatus, 1 << IntDone);
      apb_read_check(other, RegDoneInfo, {16'h0, 16'(frame.jobs[other].tag)});
      apb_write(engine, RegIntEnable, 0);
      $display("%s: %s", name, stops ? "job stopped" : "job completed");
    endtask

    task test_abort_job_end();
      int offsets[4] = '{-1, 0, 1, 2};
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e);
      foreach (offsets[i]) begin
        abort_at_end(0, offsets[i]);
        abort_at_end(1, offsets[i]);
      end
    endtask

    // The last beat of one engine's one-CTU tile is taken gap edges after its last B (before it
    // when gap is negative), the job ends on the later of the two, E, and the ABORT write
    // completes offset edges after E. The other engine's last beat and last B wait until E + 16,
    // so that its job runs across E, and it must see nothing of the abort.
    task abort_ends_apart(int unsigned engine, int gap, int offset);
      tme_frame frame = moving_frame(128, 64, 1);
      tme_job job = frame.jobs[engine];
      tme_job other_job;
      tme_engine target = engines[engine];
      int unsigned other = 1 - engine;
      logic [31:0] status;
      logic [31:0] end_status;
      logic [31:0] done_before;
      logic [31:0] cycles_before;
      logic [31:0] budget_before;
      logic [31:0] done_info;
      logic [31:0] cycles;
      logic [31:0] budget_info;
      logic [31:0] other_abort;
      longint idle_cycle;
      longint busy_cycle;
      longint end_cycle;
      longint beat_cycle;
      longint b_cycle;
      longint abort_cycle;
      longint irq_cycle = -1;
      int unsigned last_b;
      int apart = gap < 0 ? -gap : gap;
      bit stops = offset < 0;
      string name = $sformatf("%s, %s %0d first, abort at E%s%0d", target.name,
                              gap < 0 ? "beat" : "B", apart, offset < 0 ? "" : "+", offset);

      other_job = frame.jobs[other];
      job.budget = rng.chance(50) ? 40 : 200_000;
      foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
      apb_write(other, RegIntEnable, 0);
      apb_write(engine, RegIntEnable, 1 << (stops ? IntAbortDone : IntDone));
      apb_read(engine, RegDoneInfo, done_before);
      apb_read(engine, RegCycles, cycles_before);
      apb_read(engine, RegBudgetInfo, budget_before);
      apb_read(other, RegAbortInfo, other_abort);

      // Both ends of each tile wait
      hold_job_end(engine, job);
      last_b = target.dram.b_hold_index;
      hold_job_end(other, other_job);
      push_job(other, other_job);
      push_job(engine, job);
      idle_cycle = access_cycle;
      do begin
        apb_read(engine, RegStatus, status);
        if (!status[0]) idle_cycle = access_cycle;
      end while (!status[0]);
      busy_cycle = access_cycle;
      apb_read(other, RegStatus, status);
      if (!status[0] || status[31:16] != other_job.tag) begin
        tb_fail($sformatf("%s: STATUS 0x%08h of %s, expected job %0d running", name, status,
                          engines[other].name, other_job.tag));
      end
      while (target.sink.held_cycle == 0 || target.dram.b_held_cycle == 0) @(bench.tick);
      if (!target.sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));

      end_cycle = bench.cycle + 6 + (apart > -offset ? apart : -offset);
      beat_cycle = gap < 0 ? end_cycle - apart : end_cycle;
      b_cycle = gap < 0 ? end_cycle : end_cycle - apart;
      target.sink.release_cycle = beat_cycle;
      target.dram.b_release_cycle = b_cycle;
      engines[other].sink.release_cycle = end_cycle + 16;
      engines[other].dram.b_release_cycle = end_cycle + 16;
      fork
        while (bench.cycle <= end_cycle + 8) begin
          @(bench.tick);
          if (bench.irq && irq_cycle < 0) irq_cycle = bench.cycle;
        end
      join_none
      while (bench.cycle + 3 < end_cycle + offset) @(bench.tick);
      abort_write(engine, job.tag);
      abort_cycle = access_cycle;

      if (stops && offset <= -6) begin
        @(bench.tick);
        apb_read(engine, RegStatus, status);
        if (status[1:0] != 2'b11 || status[31:16] != job.tag) begin
          tb_fail($sformatf("%s: STATUS 0x%08h at E%0d, expected the job draining", name, status,
                            access_cycle - end_cycle));
        end
      end
      if (!stops) begin
        @(bench.tick);
        apb_read(engine, RegIntStatus, end_status);
        if ((end_status & 32'h3B) != ((1 << IntDone) | (1 << IntAbortDone))) begin
          tb_fail($sformatf("%s: INT_STATUS 0x%08h read at E+%0d, expected done and abort-done",
                            name, end_status, access_cycle - end_cycle));
        end
        apb_read_check(engine, RegAbortInfo, {16'h0, 16'(job.tag)});
        apb_read(engine, RegDoneInfo, done_info);
        apb_read(engine, RegCycles, cycles);
        apb_read(engine, RegBudgetInfo, budget_info);
      end

      // The edges at the ports
      while (job.records.size() == 0 || target.dram.b_cycles.size() <= last_b ||
             bench.cycle <= end_cycle + 8) begin
        @(bench.tick);
      end
      release_job_end(engine);
      if (job.records[0].last_cycle != beat_cycle || target.dram.b_cycles[last_b] != b_cycle ||
          abort_cycle != end_cycle + offset) begin
        tb_fail($sformatf(
                "%s: last beat on edge %0d, last B on %0d and ABORT on %0d, meant %0d, %0d and %0d",
                name,
                job.records[0].last_cycle,
                target.dram.b_cycles[last_b],
                abort_cycle,
                beat_cycle,
                b_cycle,
                end_cycle + offset
                ));
      end

      if (stops) begin
        job.aborted = 1;
        wait_abort_done(engine, job.tag, 1);
        apb_read(engine, RegIntStatus, status);
        if (status[IntDone]) tb_fail($sformatf("%s: done raised for an aborted job", name));
        if (irq_cycle >= 0 && irq_cycle <= end_cycle) begin
          tb_fail($sformatf("%s: irq_o for abort-done high on E%0d, before the drain could end",
                            name, irq_cycle - end_cycle));
        end
        apb_read_check(engine, RegDoneInfo, done_before);
        apb_read_check(engine, RegCycles, cycles_before);
        apb_read_check(engine, RegBudgetInfo, budget_before);
        finish_job(engine, job, frame);
      end else begin
        if (done_info[15:0] != job.tag) begin
          tb_fail($sformatf("%s: DONE_INFO 0x%08h does not name job %0d", name, done_info,
                            job.tag));
          job.aborted = 1;
        end
        if (cycles < end_cycle - busy_cycle + 1 || cycles > end_cycle + 3 - idle_cycle) begin
          tb_fail($sformatf("%s: CYCLES %0d, the ports give %0d to %0d", name, cycles,
                            end_cycle - busy_cycle + 1, end_cycle + 3 - idle_cycle));
        end
        if (irq_cycle < 0) begin
          tb_fail($sformatf("%s: irq_o low up to E+8 with done enabled", name));
        end else if (irq_cycle <= end_cycle || irq_cycle > end_cycle + 3) begin
          tb_fail($sformatf("%s: irq_o for done first seen high on E%s%0d, expected E+1 to E+3",
                            name, irq_cycle < end_cycle ? "" : "+", irq_cycle - end_cycle));
        end
        wait_abort_done(engine, job.tag, 0);
        finish_job(engine, job, frame);
        if (!job.aborted) begin
          int unsigned marked = tme_model_marked_count();
          int unsigned budget_stops = tme_model_budget_count();
          if (done_info != {16'(marked), 16'(job.tag)}) begin
            tb_fail($sformatf("%s: DONE_INFO 0x%08h, the model gives %0d marked CTUs", name,
                              done_info, marked));
          end
          if (budget_info != budget_stops) begin
            tb_fail($sformatf("%s: BUDGET_INFO 0x%08h, the model gives %0d", name, budget_info,
                              budget_stops));
          end
          if (end_status[IntBudgetStop] != (budget_stops != 0)) begin
            tb_fail($sformatf("%s: INT_STATUS 0x%08h, the model gives %0d budget-stopped CTUs",
                              name, end_status, budget_stops));
          end
        end
      end
      apb_read_check(engine, RegStatus, 0);

      // The other engine ran across E and saw nothing of the abort
      finish_job(other, other_job, frame);
      release_job_end(other);
      check_frame_field(frame);
      if (other_job.records.size() == 0 || other_job.records[0].last_cycle <= end_cycle) begin
        tb_fail($sformatf("%s: %s took its last beat on edge %0d, not after E", name,
                          engines[other].name,
                          other_job.records.size() ? other_job.records[0].last_cycle : -1));
      end
      apb_read_check(other, RegAbortInfo, other_abort);
      apb_read_check(other, RegIntStatus, 1 << IntDone);
      apb_read_check(other, RegDoneInfo, {16'h0, 16'(other_job.tag)});
      apb_read_check(other, RegStatus, 0);
      apb_write(engine, RegIntEnable, 0);
      $display("%s: %s, irq_o %s", name, stops ? "job stopped" : "job completed",
               irq_cycle < 0 ? "low up to E+8" :
               $sformatf("seen high on E+%0d", irq_cycle - end_cycle));
    endtask

    // Each engine in turn ends its job while the other runs, with the ABORT on the edge before
    // the earlier end, on it, on the edge before the later end, on it and on the two after it
    task test_abort_ends_apart();
      int unsigned count = 0;
      setup_tables(program_small());
      foreach (engines[e]) dram_plain(e);
      for (int k = 1; k <= 4; k++) begin
        for (int sign = -1; sign <= 1; sign += 2) begin
          int offsets[6] = '{-k - 1, -k, -1, 0, 1, 2};
          foreach (offsets[o]) begin
            if (k == 1 && o == 1) continue;
            abort_ends_apart(count++ % 2, sign * k, offsets[o]);
          end
        end
      end
    endtask

    // irq_o a few cycles after the last register access, once it has settled
    task check_irq(bit expected, string when);
      repeat (3) @(bench.tick);
      if (bench.irq != expected)
        tb_fail($sformatf("irq_o %0b, expected %0b: %s", bench.irq, expected, when));
    endtask
  endclass

endpackage
