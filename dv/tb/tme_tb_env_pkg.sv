// Environment of the top-level tests: jobs, tables, bus access and checking
package tme_tb_env_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;

  // One APB access as the port monitor saw it complete
  typedef struct {
    longint at;
    int unsigned addr;
    bit write;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit slverr;
  } tme_access_t;

  // Log of the ports, sampled every edge. Sample k holds the port values just before edge k
  // (bench.cycle k), so a handshake on edge k is in sample k and a register written on edge k
  // shows from sample k + 1. A testbench with several engines gives each a monitor of its own
  // through sample().
  class tme_port_monitor;
    event tick;
    longint sampled_edge;
    tme_access_t accesses[$];
    longint irq_edges[$];
    bit irq_levels[$];
    longint ar_starts[$];
    longint aw_starts[$];
    longint record_rises[$];
    longint error_b[$];
    int unsigned records[int unsigned];
    longint record_edge[int unsigned];
    int unsigned bursts[int unsigned];
    longint burst_edge[int unsigned];
    tme_job watched[$];
    int reads_open;
    int writes_open;
    int beats_owed;
    int unsigned record_beat;
    int unsigned record_tag;
    logic t_valid;
    logic t_ready;
    longint last_response;
    longint last_beat;
    int unsigned reset_rises;
    longint ready_samples;
    int unsigned checks;

    virtual function tme_port_sample_t sample();
      return bench.ports;
    endfunction

    task run();
      tme_port_sample_t now;
      tme_port_sample_t last;
      int unsigned field_addrs[$];
      @(bench.tick);
      last = sample();
      forever begin
        @(bench.tick);
        now = sample();
        sampled_edge = bench.cycle;

        // RREADY and BREADY low in reset, still low on the first edge after it, high from then on
        if (now.rst_n !== 1'b1) begin
          if (now.r_ready !== 1'b0 || now.b_ready !== 1'b0) begin
            tb_fail($sformatf("edge %0d: RREADY %b BREADY %b in reset", sampled_edge, now.r_ready,
                              now.b_ready));
          end
        end else if (last.rst_n !== 1'b1) begin
          reset_rises++;
          if (now.r_ready !== 1'b0 || now.b_ready !== 1'b0) begin
            tb_fail($sformatf("edge %0d: RREADY %b BREADY %b before the first edge after reset",
                              sampled_edge, now.r_ready, now.b_ready));
          end
        end else if (now.r_ready !== 1'b1 || now.b_ready !== 1'b1) begin
          tb_fail($sformatf("edge %0d: RREADY %b BREADY %b with rst_ni high since edge %0d",
                            sampled_edge, now.r_ready, now.b_ready, sampled_edge - 1));
        end else begin
          ready_samples++;
        end

        // Interrupt line, logged by the edge that changed it
        if (now.irq !== last.irq) begin
          irq_edges.push_back(sampled_edge - 1);
          irq_levels.push_back(now.irq === 1'b1);
        end

        if (now.rst_n === 1'b1) begin
          if (now.psel && now.penable && now.pready) begin
            accesses.push_back('{sampled_edge, now.paddr, now.pwrite, now.pwdata, now.prdata,
                                 now.pslverr});
          end

          // A burst starts where a valid is high that is not an offer held from the sample before
          if (now.ar_valid && !(last.ar_valid && !last.ar_ready)) ar_starts.push_back(sampled_edge);
          if (now.aw_valid && !(last.aw_valid && !last.aw_ready)) aw_starts.push_back(sampled_edge);
          if (now.t_valid && !last.t_valid && record_beat == 0) record_rises.push_back(sampled_edge);

          // Handshakes
          if (now.ar_valid && now.ar_ready) reads_open++;
          if (now.r_valid && now.r_ready) begin
            last_response = sampled_edge;
            if (now.r_last) reads_open--;
          end
          if (now.aw_valid && now.aw_ready) begin
            writes_open++;
            beats_owed += int'(now.aw_len) + 1;
            field_addrs.push_back(now.aw_addr);
          end
          if (now.w_valid && now.w_ready) beats_owed--;
          if (now.b_valid && now.b_ready) begin
            int unsigned addr = field_addrs.size() > 0 ? field_addrs.pop_front() : 0;
            last_response = sampled_edge;
            writes_open--;
            if (now.b_resp != AxiRespOkay) error_b.push_back(sampled_edge);
            foreach (watched[i]) begin
              tme_job job = watched[i];
              if (addr >= job.fout_base && addr < job.fout_base + job.block_rows() * job.fout_stride)
              begin
                bursts[job.tag] = count(bursts, job.tag) + 1;
                burst_edge[job.tag] = sampled_edge;
              end
            end
          end
          if (now.t_valid && now.t_ready) begin
            if (record_beat == 0) record_tag = now.t_tag;
            last_beat = sampled_edge;
            record_beat++;
            if (record_beat == TbCfg.RecordBeats) begin
              record_beat = 0;
              records[record_tag] = count(records, record_tag) + 1;
              record_edge[record_tag] = sampled_edge;
            end
          end
        end else begin
          reads_open = 0;
          writes_open = 0;
          beats_owed = 0;
          record_beat = 0;
          field_addrs.delete();
        end
        t_valid = now.t_valid;
        t_ready = now.t_ready;
        last = now;
        ->tick;
      end
    endtask

    function int unsigned count(const ref int unsigned counts[int unsigned], int unsigned tag);
      return counts.exists(tag) ? counts[tag] : 0;
    endfunction

    // The tests' APB tasks return on the tick of the completing edge, which may run ahead of
    // the monitor's sample of that edge
    task sync();
      while (sampled_edge < bench.cycle) @(tick);
    endtask

    task wait_for(longint target);
      sync();
      while (sampled_edge < target) @(tick);
    endtask

    // Level of irq_o in sample k
    function bit irq_at(longint sample);
      bit level = 0;
      foreach (irq_edges[i]) begin
        if (irq_edges[i] < sample) level = irq_levels[i];
      end
      return level;
    endfunction

    // irq_o changes to level on the target edge, and on no edge from first up to it
    task irq_on(longint target, bit level, string what, longint first = -1);
      wait_for(target + 1);
      checks++;
      if (irq_at(target) == level || irq_at(target + 1) != level) begin
        tb_fail($sformatf("%s on edge %0d: irq_o should change to %0b there, is %0b before, %0b after",
                          what, target, level, irq_at(target), irq_at(target + 1)));
      end
      foreach (irq_edges[i]) begin
        if (first >= 0 && irq_edges[i] >= first && irq_edges[i] < target) begin
          tb_fail($sformatf("%s: irq_o changed on edge %0d, before edge %0d", what, irq_edges[i],
                            target));
        end
      end
    endtask

    // irq_o stays at its level from edge first to edge last
    task irq_still(longint first, longint last, string what);
      wait_for(last + 1);
      checks++;
      foreach (irq_edges[i]) begin
        if (irq_edges[i] >= first && irq_edges[i] <= last) begin
          tb_fail($sformatf("%s: irq_o changed on edge %0d", what, irq_edges[i]));
        end
      end
    endtask

    // Edge from first to last on which irq_o rises, or -1
    task irq_rise(longint first, longint last, string what, output longint rise);
      wait_for(last + 1);
      checks++;
      rise = -1;
      if (irq_at(first)) begin
        tb_fail($sformatf("%s: irq_o already high before edge %0d", what, first));
        return;
      end
      foreach (irq_edges[i]) begin
        if (irq_edges[i] >= first && irq_edges[i] <= last && irq_levels[i] && rise < 0) begin
          rise = irq_edges[i];
        end
      end
      if (rise < 0) begin
        tb_fail($sformatf("%s: irq_o did not rise from edge %0d to edge %0d", what, first, last));
      end
    endtask

    // First edge after edge first on which irq_o rises, or -1 so far
    function longint irq_rise_after(longint first);
      foreach (irq_edges[i]) begin
        if (irq_edges[i] > first && irq_levels[i]) return irq_edges[i];
      end
      return -1;
    endfunction

    // Completion edge of the last access to an address
    function longint last_access(int unsigned addr, bit write);
      for (int i = accesses.size() - 1; i >= 0; i--) begin
        if (accesses[i].addr == addr && accesses[i].write == write) return accesses[i].at;
      end
      return -1;
    endfunction

    // APB requests given to the requester at once complete three edges apart, because it
    // starts a setup phase on the edge after it takes a request
    task send(tme_apb_request requests[$], output longint edges[$]);
      int unsigned first;
      sync();
      first = accesses.size();
      foreach (requests[i]) bench.apb.put(requests[i]);
      while (!requests[$].done || accesses.size() < first + requests.size()) @(tick);
      edges.delete();
      foreach (requests[i]) begin
        tme_access_t access = accesses[first+i];
        if (access.addr != requests[i].addr || access.write != requests[i].write) begin
          $fatal(1, "APB monitor out of step with the requests at edge %0d", access.at);
        end
        edges.push_back(access.at);
      end
    endtask

    // One access completing on the target edge, given to the requester three edges before it
    task access_at(longint target, bit write, int unsigned addr, logic [31:0] wdata,
                   output logic [31:0] rdata, output bit slverr);
      longint edges[$];
      sync();
      if (sampled_edge > target - 3) begin
        tb_fail($sformatf("APB access to 0x%03h cannot complete on edge %0d, edge %0d has passed",
                          addr, target, sampled_edge));
      end
      wait_for(target - 3);
      send('{request(write, addr, wdata)}, edges);
      rdata  = accesses[$].rdata;
      slverr = accesses[$].slverr;
      if (edges[0] != target) begin
        tb_fail($sformatf("APB access to 0x%03h completed on edge %0d, the check needs edge %0d",
                          addr, edges[0], target));
      end
    endtask

    function tme_apb_request request(bit write, int unsigned addr, logic [31:0] wdata = '0);
      tme_apb_request r = new();
      r.write = write;
      r.addr  = addr;
      r.wdata = wdata;
      return r;
    endfunction

    // Register value check with a named edge
    function void check_value(string what, logic [31:0] seen, logic [31:0] expected,
                              logic [31:0] mask = '1);
      checks++;
      if ((seen & mask) != (expected & mask)) begin
        tb_fail($sformatf("%s: 0x%08h, expected 0x%08h (mask 0x%08h)", what, seen, expected, mask));
      end
    endfunction
  endclass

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
