// Environment of the top-level tests: jobs, tables, bus access and checking
package tme_tb_env_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;

  class tme_env;
    tme_dram_state dram;
    tme_sink_state sink;
    string test_name;
    int unsigned seed;
    tme_rng rng;
    tme_content content;
    tme_layout layout;
    tme_checker scoreboard;
    tme_job jobs[$];
    int unsigned next_tag = 1;
    int unsigned model_next;
    longint watchdog_limit = 3_000_000;
    bit drain_check = 1;
    bit refine_jobs;
    logic [7:0] field_fill = 8'h5A;
    longint last_record_cycle;
    int unsigned drain_checks;
    logic [31:0] fme_staged;
    logic [31:0] tile_staged;
    // Edge on which the access phase of the last register access completed
    longint access_cycle;

    function new();
      dram = bench.dram;
      sink = bench.sink;
    endfunction

    task clock(int unsigned cycles = 1);
      repeat (cycles) @(bench.tick);
    endtask

    // Register access through the APB model; every write is mirrored to the reference model,
    // and a write the block refuses is dropped there as well
    task apb_access(input bit write, input int unsigned addr, input logic [31:0] wdata,
                    output logic [31:0] rdata, output bit slverr);
      tme_apb_request request = new();
      request.write = write;
      request.addr  = addr;
      request.wdata = wdata;
      bench.apb.put(request);
      while (!request.done) @(bench.tick);
      rdata  = request.rdata;
      slverr = request.slverr;
      access_cycle = request.cycle;
    endtask

    task apb_write(input int unsigned addr, input logic [31:0] data, input bit expect_err = 0);
      logic [31:0] unused;
      bit slverr;
      apb_access(1, addr, data, unused, slverr);
      tme_model_apb_write(addr, data);
      if (slverr) tme_model_apb_refused();
      if (addr == RegFme && !slverr) fme_staged = data & ~undefined_bits(RegFme);
      if (addr == RegJobTile && !slverr) tile_staged = data & ~undefined_bits(RegJobTile);
      if (slverr != expect_err) begin
        tb_fail($sformatf(
                "APB write 0x%03h = 0x%08h: PSLVERR expected %0b seen %0b",
                addr,
                data,
                expect_err,
                slverr
                ));
      end
    endtask

    task apb_read(input int unsigned addr, output logic [31:0] data, input bit expect_err = 0);
      bit slverr;
      apb_access(0, addr, '0, data, slverr);
      if (slverr != expect_err) begin
        tb_fail($sformatf("APB read 0x%03h: PSLVERR expected %0b seen %0b", addr, expect_err, slverr
                ));
      end
    endtask

    task apb_read_check(input int unsigned addr, input logic [31:0] expected,
                        input logic [31:0] mask = '1);
      logic [31:0] data;
      apb_read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        tb_fail(
            $sformatf(
            "APB read 0x%03h: expected 0x%08h seen 0x%08h (mask 0x%08h)", addr, expected, data, mask
            ));
      end
    endtask


    // Start and end of every test
    task env_start(string name);
      test_name = name;
      if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
      void'($value$plusargs("max_cycles=%d", watchdog_limit));
      void'($value$plusargs("error_limit=%d", tb_error_limit));
      $display("test %s seed %0d build %s", name, seed, TbCfg.Lanes == 2 ? "large" : "small");
      rng = new(seed);
      content = new(seed ^ 32'h1234_5678);
      tb_mem_init(MemBytes);
      tme_model_init(TbCfg.Lanes == 2);
      // The block refines jobs with the flag set, and +refine sets it on every job
      tme_model_build_refinement(1);
      tme_model_build_bi(TbCfg.Bi);
      refine_jobs = $test$plusargs("refine");
      layout = new(4096, MemBytes);
      dram.layout = layout;
      scoreboard = new();
      fork
        watchdog();
        record_monitor();
      join_none
      reset_block(20);
    endtask

    task env_finish();
      int unsigned errors;
      foreach (jobs[i]) begin
        if (!jobs[i].checked)
          tb_fail($sformatf("job %0d was pushed but never checked", jobs[i].tag));
      end
      void'(layout.check_guards());
      errors = tb_errors + dram.protocol_errors + sink.protocol_errors;
      $display(
          "records checked %0d, entries checked %0d, marked %0d, budget stops %0d, drain bounds %0d",
          scoreboard.records_checked, scoreboard.entries_checked, scoreboard.marked_records,
          scoreboard.budget_stops, drain_checks);
      $display("TEST %s %s after %0d cycles (%0d errors)", test_name, errors ? "FAILED" : "PASSED",
               bench.cycle, errors);
      if (errors != 0) $error("test %s failed", test_name);
      $finish;
    endtask

    task watchdog();
      while (bench.cycle < watchdog_limit) @(bench.tick);
      $display("watchdog: %0d cycles, %0d records received, jobs pushed %0d", bench.cycle,
               sink.records_received, jobs.size());
      $fatal(1, "watchdog expired in test %s", test_name);
    endtask

    // Reset of the block, the memory model and the sink together
    task reset_block(int unsigned cycles);
      fme_staged  = 0;
      tile_staged = 0;
      bench.rst_n = 1'b0;
      repeat (cycles) @(bench.tick);
      bench.rst_n = 1'b1;
    endtask

    // Records go to their job by tag and are checked on arrival
    task record_monitor();
      forever begin
        tme_record record;
        tme_job job;
        sink.records.get(record);
        job = null;
        foreach (jobs[i]) begin
          if (jobs[i].tag == record.header.tag && !jobs[i].checked && !jobs[i].expect_reject) begin
            job = jobs[i];
          end
        end
        if (job == null) begin
          tb_fail($sformatf(
                  "record of CTU (%0d,%0d) with tag %0d belongs to no running job",
                  record.header.cx,
                  record.header.cy,
                  record.header.tag
                  ));
          continue;
        end
        check_drain_bound(job, record);
        job.records.push_back(record);
        scoreboard.check_record(job, record, job.records.size() - 1);
        last_record_cycle = record.last_cycle;
      end
    endtask

    // The drain bound holds with an always-ready sink and read latency up to 64. The first
    // record is timed from the push or the previous record, which is never later than the
    // start of the job, so the check is if anything stricter than the rule.
    function void check_drain_bound(tme_job job, tme_record record);
      longint bound = longint'(job.budget) + TbCfg.DrainBound;
      longint start;
      bit applies = drain_check && sink.ready_pct == 100 && sink.stall_max == 0 &&
          sink.slow_from_beat == 0 && sink.hold_beat < 0 &&
          dram.latency_max <= 64 && dram.ar_ready_pct == 100 && dram.timed_armed.size() == 0 &&
          dram.timed_fired.size() == 0;
      if (!applies) return;
      drain_checks++;
      if (job.records.size() == 0) begin
        start = job.push_cycle > last_record_cycle ? job.push_cycle : last_record_cycle;
        bound = 2 * bound;
      end else begin
        start = job.records[job.records.size()-1].last_cycle;
      end
      job.note_spacing(record.last_cycle - start, job.records.size() == 0);
      if (record.last_cycle - start > bound) begin
        tb_fail($sformatf(
                "job %0d record %0d ended %0d cycles after %s, the bound is %0d",
                job.tag,
                job.records.size(),
                record.last_cycle - start,
                job.records.size() == 0 ? "the job was pushed" : "the previous record",
                bound
                ));
      end
    endfunction

    // Tables
    int unsigned lambda_written[NumQp];

    task write_lambda(int unsigned qp, int unsigned value, bit expect_err = 0);
      apb_write(RegLambda + 4 * qp, value, expect_err);
      if (!expect_err) begin
        lambda_written[qp] = value;
        scoreboard.lambda_table[qp] = value & 16'hFFFF;
      end
    endtask

    task write_lambda_table(bit random_values = 0);
      for (int unsigned q = 0; q < NumQp; q++) begin
        write_lambda(q, random_values ? rng.below(1 << (4 + rng.below(9))) : default_lambda(q));
      end
    endtask

    task write_program(int unsigned index, tme_program steps, bit expect_err = 0);
      foreach (steps[s]) begin
        apb_write(RegStep + 64 * index + 8 * s, steps[s].low_word(), expect_err);
        apb_write(RegStep + 64 * index + 8 * s + 4, steps[s].high_word(), expect_err);
      end
    endtask

    // Usual programs
    function tme_program program_small();
      tme_program p;
      p.push_back(step(SrcMvp, 2, 6, 4, 2));
      p.push_back(step(SrcPrior, 1, 1, 1, 0, 0, 0, 1));
      return p;
    endfunction

    // Step 1 hexagon read as 32 samples wide and 16 high in full extent, step 2 as 8 by 8
    function tme_program program_two_step();
      tme_program p;
      p.push_back(step(SrcMvp, 2, 16, 8, 8));
      p.push_back(step(SrcPrior, 1, 4, 4, 0, 0, 0, 1));
      return p;
    endfunction

    // Job with its own buffers at the usual strides
    function tme_job new_job(int unsigned width, int unsigned height, int unsigned stride_pad = 0,
                             bit bit10 = 0);
      tme_job job = new();
      int unsigned bps;
      job.width = width;
      job.height = height;
      job.bit10 = bit10;
      bps = job.bps();
      job.num_refs = 1;
      job.refine = refine_jobs;
      job.range_x = TbCfg.RangeX;
      job.range_y = TbCfg.RangeY;
      job.budget = 200_000;
      job.program_index = 0;
      job.tag = next_tag++;
      job.src_stride = ((width * bps + 63) / 64) * 64 + stride_pad;
      job.ref_stride[0] = job.src_stride;
      job.ref_stride[1] = job.src_stride;
      job.qp_stride = ((job.ctu_cols() + 63) / 64) * 64;
      job.fout_stride = ((16 * job.block_cols() + 63) / 64) * 64 + stride_pad;
      job.fin_stride = job.fout_stride;
      job.src_base = layout.alloc($sformatf("source %0d", job.tag), height * job.src_stride);
      job.ref_base[0] =
          layout.alloc($sformatf("reference %0d", job.tag), height * job.ref_stride[0]);
      job.qp_base = layout.alloc($sformatf("QP map %0d", job.tag), job.ctu_rows() * job.qp_stride);
      job.fout_base =
          layout.alloc($sformatf("field out %0d", job.tag), job.block_rows() * job.fout_stride, 1);
      job.tscale[0] = 256;
      job.tscale[1] = 256;
      return job;
    endfunction

    // Textured reference, source moved by per-block MVs within max_mv, noise and QPs
    function void fill_moving(tme_job job, int unsigned max_mv = 12, int unsigned noise = 2);
      int dx[];
      int dy[];
      int unsigned blocks = job.block_cols() * job.block_rows();
      int global_x = rng.range(-int'(max_mv), int'(max_mv));
      int global_y = rng.range(-int'(max_mv), int'(max_mv));
      dx = new[blocks];
      dy = new[blocks];
      foreach (dx[i]) begin
        dx[i] = rng.chance(70) ? global_x : rng.range(-int'(max_mv), int'(max_mv));
        dy[i] = rng.chance(70) ? global_y : rng.range(-int'(max_mv), int'(max_mv));
      end
      content.fill_texture(job.ref_base[0], job.ref_stride[0], job.bps(), job.width, job.height);
      content.fill_moved(job.src_base, job.src_stride, job.ref_base[0], job.ref_stride[0],
                         job.bps(), job.width, job.height, dx, dy, noise);
      content.fill_qp(job.qp_base, job.qp_stride, job.ctu_cols(), job.ctu_rows(), 22, 37);
    endfunction

    // Bits of a staging register that the register map leaves undefined
    function logic [31:0] undefined_bits(int unsigned addr);
      case (addr)
        RegJobSize: return 32'hE000_C000;
        RegJobCtrl: return 32'h0000_F080;
        RegJobRange: return 32'hFF00_FF00;
        RegJobBudget: return 32'hFFF0_0000;
        RegFme: return 32'hFFFF_00FC;
        RegJobTile: return 32'hFF00_FF80;
        default: return 32'h0;
      endcase
    endfunction

    // Push the staging registers of a job; with undefined_ones every undefined bit is written as
    // one, which must change nothing
    task push_job(tme_job job, bit expect_full = 0, bit undefined_ones = 0);
      logic [31:0] mask = undefined_ones ? '1 : '0;
      if (!expect_full && !job.expect_reject) begin
        int unsigned first = job.field_shared ? 64 * job.tile_first : 0;
        int unsigned last = job.field_shared ? 64 * (job.tile_last() + 1) : job.fout_stride;
        job.field_before = new[job.block_rows() * job.fout_stride];
        for (int unsigned by = 0; by < job.block_rows(); by++) begin
          for (int unsigned i = 0; i < job.fout_stride; i++) begin
            int unsigned addr = job.fout_base + by * job.fout_stride + i;
            if (i >= first && i < last) tb_mem_write8(addr, field_fill ^ addr[7:0]);
            job.field_before[by*job.fout_stride+i] = tb_mem_read8(addr);
          end
        end
      end
      apb_write(RegJobSize, job.size_word() | (undefined_bits(RegJobSize) & mask));
      apb_write(RegJobCtrl, job.ctrl_word() | (undefined_bits(RegJobCtrl) & mask));
      apb_write(RegJobRange, job.range_word() | (undefined_bits(RegJobRange) & mask));
      apb_write(RegJobBudget, job.budget | (undefined_bits(RegJobBudget) & mask));
      apb_write(RegSrcBase, job.src_base);
      apb_write(RegSrcStride, job.src_stride);
      apb_write(RegRef0Base, job.ref_base[0]);
      apb_write(RegRef0Stride, job.ref_stride[0]);
      apb_write(RegRef1Base, job.ref_base[1]);
      apb_write(RegRef1Stride, job.ref_stride[1]);
      apb_write(RegQpBase, job.qp_base);
      apb_write(RegQpStride, job.qp_stride);
      apb_write(RegFinBase, job.fin_base);
      apb_write(RegFinStride, job.fin_stride);
      apb_write(RegFoutBase, job.fout_base);
      apb_write(RegFoutStride, job.fout_stride);
      apb_write(RegTscale, {16'(job.tscale[1]), 16'(job.tscale[0])});
      // JOB_FME is written only when the job asks for another value than the one staged, so a
      // job that leaves it alone runs with what software wrote last
      if (job.metric < 0 || job.clip < 0) begin
        if (job.metric < 0) job.metric = fme_staged[1:0];
        if (job.clip < 0) job.clip = fme_staged[15:8];
      end
      if (job.fme_word() != fme_staged || undefined_ones) begin
        apb_write(RegFme, job.fme_word() | (undefined_bits(RegFme) & mask));
      end
      // Likewise JOB_TILE, which jobs without a tile never write
      if (job.tile_word() != tile_staged || undefined_ones) begin
        apb_write(RegJobTile, job.tile_word() | (undefined_bits(RegJobTile) & mask));
        // A refused JOB_TILE would run the job on another tile, and nothing after it can pass
        if (tile_staged != job.tile_word()) $fatal(1, "JOB_TILE write refused, test %s", test_name);
      end
      apb_write(RegPush, 1, expect_full);
      if (!expect_full) begin
        job.index = jobs.size();
        job.push_cycle = bench.cycle;
        jobs.push_back(job);
      end
    endtask

    // A job is done once DONE_INFO names it or a job pushed after it
    task wait_done(tme_job job);
      forever begin
        logic [31:0] info;
        int latest = -1;
        apb_read(RegDoneInfo, info);
        foreach (jobs[i]) begin
          if (jobs[i].tag == info[15:0] && !jobs[i].expect_reject && !jobs[i].aborted) latest = i;
        end
        if (latest >= int'(job.index)) break;
        repeat (200) @(bench.tick);
      end
    endtask

    task wait_rejected(tme_job job);
      logic [31:0] info;
      do begin
        repeat (20) @(bench.tick);
        apb_read(RegRejectInfo, info);
      end while (info[15:0] != job.tag);
      if (info[19:16] != job.expect_reason) begin
        tb_fail($sformatf(
                "job %0d rejected with reason %0d, expected %0d",
                job.tag,
                info[19:16],
                job.expect_reason
                ));
      end
    endtask

    // Run the model on the next job in push order and compare
    task model_check(tme_job job);
      int records;
      bit timed = dram.timed_fired.size() > 0;
      if (job.index != model_next) begin
        tb_fail($sformatf("job %0d checked out of push order", job.tag));
      end
      model_next = job.index + 1;
      foreach (dram.timed_fired[i]) begin
        $display("read error injected by time: ID %0d 0x%08h to 0x%08h", dram.timed_fired[i].id,
                 dram.timed_fired[i].lo, dram.timed_fired[i].hi);
        tme_model_error_range(dram.timed_fired[i].lo, dram.timed_fired[i].hi);
      end
      dram.timed_fired.delete();
      records = tme_model_run();
      job.checked = 1;
      if (timed) begin
        tme_model_error_clear();
        foreach (dram.error_ranges[i]) begin
          tme_model_error_range(dram.error_ranges[i].lo, dram.error_ranges[i].hi);
        end
      end
      if (job.expect_reject) begin
        if (records != -int'(job.expect_reason)) begin
          tb_fail($sformatf(
                  "job %0d: the model gives %0d, expected rejection %0d",
                  job.tag,
                  records,
                  job.expect_reason
                  ));
        end
        if (job.records.size() != 0) tb_fail($sformatf("rejected job %0d sent records", job.tag));
        return;
      end
      if (records != int'(job.ctus())) begin
        tb_fail($sformatf(
                "job %0d (%s): the model gives %0d records for %0d CTUs",
                job.tag,
                job.describe(),
                records,
                job.ctus()
                ));
        if (records <= 0) return;
      end
      job.model_records = records;
      void'(scoreboard.compare_records(job));
      void'(scoreboard.compare_field(job));
      if (!job.aborted) begin
        scoreboard.check_field_against_records(job);
        scoreboard.check_mvps(job);
      end
      void'(layout.check_guards());
    endtask

    // Wait for a job, then check it and every earlier one
    task finish_job(tme_job job);
      foreach (jobs[i]) begin
        if (i <= job.index && !jobs[i].checked) begin
          if (jobs[i].expect_reject) wait_rejected(jobs[i]);
          else if (!jobs[i].aborted) wait_done(jobs[i]);
          repeat (4) @(bench.tick);
          $display("job %0d done at cycle %0d: %s, %0d records", jobs[i].tag, bench.cycle,
                   jobs[i].describe(), jobs[i].records.size());
          if (jobs[i].spacings != 0) $display("%s", jobs[i].spacing_report());
          model_check(jobs[i]);
        end
      end
    endtask

    // Push and check one job
    task run_job(tme_job job);
      push_job(job);
      finish_job(job);
    endtask

    // Read error ranges, in the memory model and the reference model alike
    function void add_read_error(int unsigned lo, int unsigned hi,
                                 logic [1:0] resp = AxiRespSlverr);
      dram.error_ranges.push_back('{lo, hi, resp});
      tme_model_error_range(lo, hi);
    endfunction

    // Memory timing presets
    function void dram_plain(int unsigned latency = 16);
      dram.latency_min  = latency;
      dram.latency_max  = latency;
      dram.ar_ready_pct = 100;
      dram.aw_ready_pct = 100;
      dram.w_ready_pct  = 100;
      dram.interleave   = 0;
    endfunction

    function void dram_busy();
      dram.latency_min  = 10;
      dram.latency_max  = 120;
      dram.ar_ready_pct = 70;
      dram.aw_ready_pct = 60;
      dram.w_ready_pct  = 60;
      dram.interleave   = 1;
    endfunction

    // Usual set-up: tables and a program
    task setup_tables();
      write_lambda_table();
      write_program(0, program_small());
    endtask
  endclass

endpackage
