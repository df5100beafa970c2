// Environment of the tme_tile2 tests: two engines, one memory image and one motion field
package tme_tb2_env_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;
  import tme_tb_env_pkg::*;

  localparam int unsigned Engines = 2;
  localparam int unsigned WindowBytes = 'h1000;

  // Engine 1's tags start here, so that a record on the wrong stream names a job of the
  // other engine
  localparam int unsigned TagStride = 'h4000;

  // Memory model and sink states of the engines, handed to the testbench top, and each
  // engine's ports as sampled by the top on every edge
  class tme_tb2_bench;
    tme_dram_state dram[Engines];
    tme_sink_state sink[Engines];
    tme_port_sample_t ports[Engines];

    function new();
      foreach (dram[e]) begin
        dram[e] = new();
        sink[e] = new();
      end
    endfunction
  endclass

  tme_tb2_bench bench2 = new();

  // Port monitor of one engine: its AXI port and stream, with the shared APB and irq_o
  class tme_engine_monitor extends tme_port_monitor;
    int unsigned engine;

    function new(int unsigned engine);
      this.engine = engine;
    endfunction

    virtual function tme_port_sample_t sample();
      return bench2.ports[engine];
    endfunction
  endclass

  // What the tests know of one engine: its jobs, and the registers written to its window, which
  // the reference model gets again for each job
  class tme_engine;
    int unsigned index;
    string name;
    tme_dram_state dram;
    tme_sink_state sink;
    tme_checker scoreboard;
    tme_job jobs[$];
    int unsigned next_tag;
    int unsigned model_next;
    longint last_record_cycle;
    logic [31:0] staging[int unsigned];
    logic [31:0] tables[int unsigned];
    logic [31:0] job_staging[int unsigned][int unsigned];
    logic [31:0] job_tables[int unsigned][int unsigned];
    int unsigned drain_checks;

    function new(int unsigned index);
      this.index = index;
      name = $sformatf("engine %0d", index);
      dram = bench2.dram[index];
      sink = bench2.sink[index];
      scoreboard = new();
      next_tag = 1 + index * TagStride;
    endfunction

    // What reset clears
    function void forget_registers();
      staging.delete();
      tables.delete();
      foreach (scoreboard.lambda_table[q]) scoreboard.lambda_table[q] = 0;
    endfunction
  endclass

  // One picture split into tiles, one job per engine, over one motion field
  class tme_frame;
    tme_job jobs[Engines];
    int unsigned split;
    int field_model[Engines][int unsigned];
  endclass

  class tme_tile2_env;
    tme_engine engines[Engines];
    tme_env pictures;
    string test_name;
    int unsigned seed;
    tme_rng rng;
    tme_content content;
    tme_layout layout;
    longint watchdog_limit = 3_000_000;
    bit drain_check = 1;
    logic [7:0] field_fill = 8'h5A;
    // Edge on which the access phase of the last register access completed
    longint access_cycle;

    function new();
      foreach (engines[e]) engines[e] = new(e);
    endfunction

    task clock(int unsigned cycles = 1);
      repeat (cycles) @(bench.tick);
    endtask

    // Register access to one engine's window. Writes are kept for the reference model, apart
    // from those the engine refused.
    task apb_access(input int unsigned engine, input bit write, input int unsigned addr,
                    input logic [31:0] wdata, output logic [31:0] rdata, output bit slverr);
      tme_apb_request request = new();
      request.write = write;
      request.addr  = engine * WindowBytes + addr;
      request.wdata = wdata;
      bench.apb.put(request);
      while (!request.done) @(bench.tick);
      rdata  = request.rdata;
      slverr = request.slverr;
      access_cycle = request.cycle;
    endtask

    task apb_write(input int unsigned engine, input int unsigned addr, input logic [31:0] data,
                   input bit expect_err = 0);
      logic [31:0] unused;
      bit slverr;
      tme_engine target = engines[engine];
      apb_access(engine, 1, addr, data, unused, slverr);
      if (!slverr) begin
        if (addr >= RegJobSize && addr <= RegJobTile) target.staging[addr] = data;
        if (addr >= RegLambda && addr < RegLambda + 4 * NumQp) begin
          target.tables[addr] = data;
          target.scoreboard.lambda_table[(addr-RegLambda)/4] = data & 16'hFFFF;
        end
        if (addr >= RegStep && addr < RegStep + 64 * NumPrograms) target.tables[addr] = data;
      end
      if (slverr != expect_err) begin
        tb_fail($sformatf(
                "%s APB write 0x%03h = 0x%08h: PSLVERR expected %0b seen %0b",
                target.name,
                addr,
                data,
                expect_err,
                slverr
                ));
      end
    endtask

    task apb_read(input int unsigned engine, input int unsigned addr, output logic [31:0] data,
                  input bit expect_err = 0);
      bit slverr;
      apb_access(engine, 0, addr, '0, data, slverr);
      if (slverr != expect_err) begin
        tb_fail($sformatf(
                "%s APB read 0x%03h: PSLVERR expected %0b seen %0b",
                engines[engine].name,
                addr,
                expect_err,
                slverr
                ));
      end
    endtask

    task apb_read_check(input int unsigned engine, input int unsigned addr,
                        input logic [31:0] expected, input logic [31:0] mask = '1);
      logic [31:0] data;
      apb_read(engine, addr, data);
      if ((data & mask) != (expected & mask)) begin
        tb_fail($sformatf(
                "%s APB read 0x%03h: expected 0x%08h seen 0x%08h (mask 0x%08h)",
                engines[engine].name,
                addr,
                expected,
                data,
                mask
                ));
      end
    endtask

    // Start and end of every test
    task env_start(string name);
      test_name = name;
      if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
      void'($value$plusargs("max_cycles=%d", watchdog_limit));
      void'($value$plusargs("error_limit=%d", tb_error_limit));
      $display("test %s seed %0d, two engines of the tile build", name, seed);
      rng = new(seed);
      content = new(seed ^ 32'h1234_5678);
      tb_mem_init(MemBytes);
      tme_model_init(1);
      tme_model_build_refinement(1);
      tme_model_build_bi(TbCfg.Bi);
      layout = new(4096, MemBytes);

      // Pictures and buffers are placed and filled as for the single engine
      pictures = new();
      pictures.rng = rng;
      pictures.content = content;
      pictures.layout = layout;
      pictures.refine_jobs = $test$plusargs("refine");
      foreach (engines[e]) engines[e].dram.layout = layout;
      fork
        watchdog();
        record_monitor(engines[0]);
        record_monitor(engines[1]);
      join_none
      reset_block(20);
    endtask

    task env_finish();
      int unsigned errors;
      int unsigned records = 0;
      int unsigned entries = 0;
      int unsigned drains = 0;
      foreach (engines[e]) begin
        foreach (engines[e].jobs[i]) begin
          if (!engines[e].jobs[i].checked) begin
            tb_fail(
                $sformatf(
                "%s job %0d was pushed but never checked", engines[e].name, engines[e].jobs[i].tag
                ));
          end
        end
      end
      void'(layout.check_guards());
      errors = tb_errors;
      foreach (engines[e]) begin
        errors += engines[e].dram.protocol_errors + engines[e].sink.protocol_errors;
        records += engines[e].scoreboard.records_checked;
        entries += engines[e].scoreboard.entries_checked;
        drains += engines[e].drain_checks;
      end
      $display("records checked %0d, entries checked %0d, drain bounds %0d", records, entries,
               drains);
      $display("TEST %s %s after %0d cycles (%0d errors)", test_name, errors ? "FAILED" : "PASSED",
               bench.cycle, errors);
      if (errors != 0) $error("test %s failed", test_name);
      $finish;
    endtask

    task watchdog();
      while (bench.cycle < watchdog_limit) @(bench.tick);
      foreach (engines[e]) begin
        $display("watchdog: %s received %0d records of %0d jobs", engines[e].name,
                 engines[e].sink.records_received, engines[e].jobs.size());
      end
      $fatal(1, "watchdog expired at cycle %0d in test %s", bench.cycle, test_name);
    endtask

    // Reset of the block, the memory models and the sinks together
    task reset_block(int unsigned cycles);
      bench.rst_n = 1'b0;
      foreach (engines[e]) engines[e].forget_registers();
      tme_model_reset();
      repeat (cycles) @(bench.tick);
      bench.rst_n = 1'b1;
    endtask

    // Records go to the job of their engine by tag and are checked on arrival
    task record_monitor(tme_engine engine);
      forever begin
        tme_record record;
        tme_job job;
        engine.sink.records.get(record);
        job = null;
        foreach (engine.jobs[i]) begin
          if (engine.jobs[i].tag == record.header.tag && !engine.jobs[i].checked &&
              !engine.jobs[i].expect_reject) begin
            job = engine.jobs[i];
          end
        end
        if (job == null) begin
          tb_fail($sformatf(
                  "%s: record of CTU (%0d,%0d) with tag %0d belongs to none of its running jobs",
                  engine.name,
                  record.header.cx,
                  record.header.cy,
                  record.header.tag
                  ));
          continue;
        end
        check_drain_bound(engine, job, record);
        job.records.push_back(record);
        engine.scoreboard.check_record(job, record, job.records.size() - 1);
        engine.last_record_cycle = record.last_cycle;
      end
    endtask

    // The drain bound of the specification, per engine, under the same conditions as for the
    // single engine: an always-ready sink and read latency up to 64
    function void check_drain_bound(tme_engine engine, tme_job job, tme_record record);
      longint bound = longint'(job.budget) + TbCfg.DrainBound;
      longint start;
      bit applies = drain_check && engine.sink.ready_pct == 100 && engine.sink.stall_max == 0 &&
          engine.sink.slow_from_beat == 0 && engine.sink.hold_beat < 0 &&
          engine.dram.latency_max <= 64 &&
          engine.dram.ar_ready_pct == 100 && engine.dram.timed_armed.size() == 0 &&
          engine.dram.timed_fired.size() == 0;
      if (!applies) return;
      engine.drain_checks++;
      if (job.records.size() == 0) begin
        start = job.push_cycle > engine.last_record_cycle ? job.push_cycle :
            engine.last_record_cycle;
        bound = 2 * bound;
      end else begin
        start = job.records[job.records.size()-1].last_cycle;
      end
      job.note_spacing(record.last_cycle - start, job.records.size() == 0);
      if (record.last_cycle - start > bound) begin
        tb_fail($sformatf(
                "%s job %0d record %0d ended %0d cycles after %s, the bound is %0d",
                engine.name,
                job.tag,
                job.records.size(),
                record.last_cycle - start,
                job.records.size() == 0 ? "the job was pushed" : "the previous record",
                bound
                ));
      end
    endfunction

    // Tables, written to one engine or to both
    task write_lambda_table(int unsigned engine);
      for (int unsigned q = 0; q < NumQp; q++)
        apb_write(engine, RegLambda + 4 * q, default_lambda(q));
    endtask

    task write_program(int unsigned engine, int unsigned index, tme_program steps,
                       bit expect_err = 0);
      foreach (steps[s]) begin
        apb_write(engine, RegStep + 64 * index + 8 * s, steps[s].low_word(), expect_err);
        apb_write(engine, RegStep + 64 * index + 8 * s + 4, steps[s].high_word(), expect_err);
      end
    endtask

    task setup_tables(tme_program steps);
      foreach (engines[e]) begin
        write_lambda_table(e);
        write_program(e, 0, steps);
      end
    endtask

    // A picture split at CTU column split: engine 0 takes the columns to its left, and engine 1
    // the rest, with a count of 0. Both jobs share the buffers, the field out included, and
    // differ in tag and tile.
    function tme_frame new_frame(int unsigned width, int unsigned height, int unsigned split,
                                 bit bit10 = 0);
      tme_frame frame = new();
      tme_job   left = pictures.new_job(width, height, 0, bit10);
      frame.split = split;
      for (int unsigned e = 0; e < Engines; e++) begin
        tme_job job = left;
        if (e > 0) begin
          job = new left;
          job.records.delete();
        end
        job.tag = engines[e].next_tag++;
        job.tile_first = e == 0 ? 0 : split;
        job.tile_cols = e == 0 ? split : 0;
        frame.jobs[e] = job;
      end
      return frame;
    endfunction

    // Field-out bytes of a frame before its jobs run
    function void clear_field(tme_frame frame);
      tme_job job = frame.jobs[0];
      for (int unsigned by = 0; by < job.block_rows(); by++) begin
        for (int unsigned i = 0; i < job.fout_stride; i++) begin
          int unsigned addr = job.fout_base + by * job.fout_stride + i;
          tb_mem_write8(addr, field_fill ^ addr[7:0]);
        end
      end
    endfunction

    // Temporal field of a frame from the field out of an earlier one
    function void take_field(tme_frame frame, tme_frame earlier);
      foreach (frame.jobs[e]) begin
        frame.jobs[e].temporal   = 1;
        frame.jobs[e].fin_base   = earlier.jobs[0].fout_base;
        frame.jobs[e].fin_stride = earlier.jobs[0].fout_stride;
      end
    endfunction

    // Push one job to its engine, keeping the register set that the model runs it with
    task push_job(int unsigned engine, tme_job job, bit expect_full = 0);
      tme_engine target = engines[engine];
      apb_write(engine, RegJobSize, job.size_word());
      apb_write(engine, RegJobCtrl, job.ctrl_word());
      apb_write(engine, RegJobRange, job.range_word());
      apb_write(engine, RegJobBudget, job.budget);
      apb_write(engine, RegSrcBase, job.src_base);
      apb_write(engine, RegSrcStride, job.src_stride);
      apb_write(engine, RegRef0Base, job.ref_base[0]);
      apb_write(engine, RegRef0Stride, job.ref_stride[0]);
      apb_write(engine, RegRef1Base, job.ref_base[1]);
      apb_write(engine, RegRef1Stride, job.ref_stride[1]);
      apb_write(engine, RegQpBase, job.qp_base);
      apb_write(engine, RegQpStride, job.qp_stride);
      apb_write(engine, RegFinBase, job.fin_base);
      apb_write(engine, RegFinStride, job.fin_stride);
      apb_write(engine, RegFoutBase, job.fout_base);
      apb_write(engine, RegFoutStride, job.fout_stride);
      apb_write(engine, RegTscale, {16'(job.tscale[1]), 16'(job.tscale[0])});
      if (job.metric < 0) job.metric = 0;
      if (job.clip < 0) job.clip = 0;
      apb_write(engine, RegFme, job.fme_word());
      apb_write(engine, RegJobTile, job.tile_word());
      apb_write(engine, RegPush, 1, expect_full);
      if (!expect_full) begin
        job.index = target.jobs.size();
        job.push_cycle = bench.cycle;
        target.job_staging[job.tag] = target.staging;
        target.job_tables[job.tag] = target.tables;
        target.jobs.push_back(job);
      end
    endtask

    task push_frame(tme_frame frame);
      foreach (frame.jobs[e]) push_job(e, frame.jobs[e]);
    endtask

    // A job is done once its engine's DONE_INFO names it or a job pushed after it. A job that
    // the engine rejected instead ends the wait at once, rather than at the watchdog.
    task wait_done(int unsigned engine, tme_job job);
      tme_engine target = engines[engine];
      forever begin
        logic [31:0] info;
        int latest = -1;
        apb_read(engine, RegDoneInfo, info);
        foreach (target.jobs[i]) begin
          if (target.jobs[i].tag == info[15:0] && !target.jobs[i].expect_reject &&
              !target.jobs[i].aborted) begin
            latest = i;
          end
        end
        if (latest >= int'(job.index)) break;
        apb_read(engine, RegRejectInfo, info);
        if (info[15:0] == job.tag) begin
          tb_fail($sformatf("%s rejected job %0d with reason %0d", target.name, job.tag, info[19:16]
                  ));
          break;
        end
        repeat (200) @(bench.tick);
      end
    endtask

    // Run the model on one engine's job with that engine's registers and read errors, and
    // compare its records. The model's field writes are kept for the frame's field check.
    function void model_check(int unsigned engine, tme_job job, tme_frame frame = null);
      tme_engine target = engines[engine];
      logic [31:0] tables[int unsigned];
      logic [31:0] staging[int unsigned];
      int records;
      if (job.index != target.model_next) begin
        tb_fail($sformatf("%s job %0d checked out of push order", target.name, job.tag));
      end
      target.model_next = job.index + 1;
      tme_model_reset();
      tme_model_error_clear();
      foreach (target.dram.error_ranges[i]) begin
        tme_model_error_range(target.dram.error_ranges[i].lo, target.dram.error_ranges[i].hi);
      end
      foreach (target.dram.timed_fired[i]) begin
        $display("%s: read error injected by time: ID %0d 0x%08h to 0x%08h", target.name,
                 target.dram.timed_fired[i].id, target.dram.timed_fired[i].lo,
                 target.dram.timed_fired[i].hi);
        tme_model_error_range(target.dram.timed_fired[i].lo, target.dram.timed_fired[i].hi);
      end
      target.dram.timed_fired.delete();
      tables  = target.job_tables[job.tag];
      staging = target.job_staging[job.tag];
      foreach (tables[addr]) tme_model_apb_write(addr, tables[addr]);
      foreach (staging[addr]) tme_model_apb_write(addr, staging[addr]);
      tme_model_apb_write(RegPush, 1);
      records = tme_model_run();
      job.checked = 1;
      if (job.expect_reject) begin
        if (records != -int'(job.expect_reason)) begin
          tb_fail($sformatf(
                  "%s job %0d: the model gives %0d, expected rejection %0d",
                  target.name,
                  job.tag,
                  records,
                  job.expect_reason
                  ));
        end
        if (job.records.size() != 0) begin
          tb_fail($sformatf("%s: rejected job %0d sent records", target.name, job.tag));
        end
        return;
      end
      if (records != int'(job.ctus())) begin
        tb_fail($sformatf(
                "%s job %0d (%s): the model gives %0d records for %0d CTUs of its tile",
                target.name,
                job.tag,
                job.describe(),
                records,
                job.ctus()
                ));
        if (records <= 0) return;
      end
      job.model_records = records;
      void'(target.scoreboard.compare_records(job));
      if (!job.aborted) begin
        target.scoreboard.check_field_against_records(job);
        target.scoreboard.check_mvps(job);
      end

      // The model's field writes of this job
      if (frame != null) begin
        for (int unsigned by = 0; by < job.block_rows(); by++) begin
          for (int unsigned i = 0; i < job.fout_stride; i++) begin
            int unsigned addr = job.fout_base + by * job.fout_stride + i;
            int expected = tme_model_field_byte(addr);
            if (expected >= 0) frame.field_model[engine][addr] = expected;
          end
        end
      end
    endfunction

    // The one field of a frame against the model's writes of both tiles, byte by byte: a byte
    // written by the model of one tile holds its value, a byte neither wrote is untouched, and
    // an aborted job may leave any of its bytes untouched
    function void check_frame_field(tme_frame frame);
      tme_job job = frame.jobs[0];
      int errors = 0;
      int unsigned both = 0;
      int unsigned written[Engines];
      for (int unsigned by = 0; by < job.block_rows(); by++) begin
        for (int unsigned i = 0; i < job.fout_stride; i++) begin
          int unsigned addr = job.fout_base + by * job.fout_stride + i;
          int unsigned seen = tb_mem_read8(addr);
          int unsigned untouched = field_fill ^ addr[7:0];
          int writer = -1;
          bit ok;
          foreach (frame.jobs[e]) begin
            if (frame.field_model[e].exists(addr)) begin
              if (writer >= 0 && both++ == 0) begin
                tb_fail($sformatf("field byte 0x%08h is written by the models of both tiles", addr
                        ));
              end
              writer = e;
              written[e]++;
            end
          end
          if (writer < 0) ok = seen == untouched;
          else if (frame.jobs[writer].aborted) begin
            ok = seen == frame.field_model[writer][addr] || seen == untouched;
          end else ok = seen == frame.field_model[writer][addr];
          if (!ok) begin
            if (errors < 16) begin
              tb_fail($sformatf(
                      "frame of jobs %0d and %0d, field block (%0d,%0d) byte %0d at 0x%08h: expected %s seen 0x%02h",
                      frame.jobs[0].tag,
                      frame.jobs[1].tag,
                      i / 16,
                      by,
                      i % 16,
                      addr,
                      writer < 0 ? $sformatf(
                          "unwritten 0x%02h", untouched
                      ) : $sformatf(
                          "0x%02h from %s", frame.field_model[writer][addr], engines[writer].name
                      ),
                      seen
                      ));
            end else begin
              tb_errors++;
            end
            errors++;
          end
        end
      end
      $display(
          "field of jobs %0d and %0d: %0d and %0d bytes written by the tiles, %0d by both, %0d wrong",
          frame.jobs[0].tag, frame.jobs[1].tag, written[0], written[1], both, errors);
      void'(layout.check_guards());
    endfunction

    // Wait for a job of one engine and check it and every earlier job of that engine
    task finish_job(int unsigned engine, tme_job job, tme_frame frame = null);
      tme_engine target = engines[engine];
      foreach (target.jobs[i]) begin
        if (i <= job.index && !target.jobs[i].checked) begin
          if (target.jobs[i].expect_reject) wait_rejected(engine, target.jobs[i]);
          else if (!target.jobs[i].aborted) wait_done(engine, target.jobs[i]);
          repeat (4) @(bench.tick);
          $display("%s job %0d done at cycle %0d: %s, %0d records", target.name, target.jobs[i].tag,
                   bench.cycle, target.jobs[i].describe(), target.jobs[i].records.size());
          if (target.jobs[i].spacings != 0)
            $display("%s %s", target.name, target.jobs[i].spacing_report());
          model_check(engine, target.jobs[i], i == job.index ? frame : null);
        end
      end
    endtask

    // Both jobs of a frame, then its field
    task finish_frame(tme_frame frame);
      foreach (frame.jobs[e]) finish_job(e, frame.jobs[e], frame);
      check_frame_field(frame);
    endtask

    task wait_rejected(int unsigned engine, tme_job job);
      logic [31:0] info;
      do begin
        repeat (20) @(bench.tick);
        apb_read(engine, RegRejectInfo, info);
      end while (info[15:0] != job.tag);
      if (info[19:16] != job.expect_reason) begin
        tb_fail($sformatf(
                "%s job %0d rejected with reason %0d, expected %0d",
                engines[engine].name,
                job.tag,
                info[19:16],
                job.expect_reason
                ));
      end
    endtask

    // Memory timing of one engine's port
    function void dram_plain(int unsigned engine, int unsigned latency = 16);
      tme_dram_state dram = engines[engine].dram;
      dram.latency_min  = latency;
      dram.latency_max  = latency;
      dram.ar_ready_pct = 100;
      dram.aw_ready_pct = 100;
      dram.w_ready_pct  = 100;
      dram.interleave   = 0;
    endfunction
  endclass

endpackage
