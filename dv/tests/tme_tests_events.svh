// Abort against a job's start and the registers across a drain, edge by edge at the ports

// Edges from the end of a job, its last beat and last B released together, to its done
longint events_done_lag = -1;

// Wait until both the last beat and the last B of a one-CTU job are held
task events_wait_held(string name);
  longint limit = bench.cycle + 400_000;
  while (sink.held_cycle == 0 || dram.b_held_cycle == 0) begin
    if (bench.cycle > limit) $fatal(1, "%s: the last beat and the last B never both waited", name);
    @(bench.tick);
  end
  if (!sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));
endtask

// Abort-done after an ABORT on edge abort_edge, seen on irq_o with only abort-done enabled
task events_abort_done(longint abort_edge, string name, output longint done_edge);
  done_edge = -1;
  while (done_edge < 0) begin
    @(timing.tick);
    done_edge = timing.irq_rise_after(abort_edge - 1);
    if (timing.sampled_edge > abort_edge + 200_000) $fatal(1, "%s: no abort-done", name);
  end
endtask

// No read, field burst or record of the aborted job starts from its cut up to edge last, and the
// drain leaves nothing open
function void events_check_cut(string name, longint abort_edge, longint address_cut,
                               longint record_cut, longint last);
  timing.checks += 3;
  foreach (timing.ar_starts[i]) begin
    if (timing.ar_starts[i] >= address_cut && timing.ar_starts[i] <= last) begin
      tb_fail($sformatf("%s on edge %0d: a read burst starts in cycle %0d", name, abort_edge,
                        timing.ar_starts[i]));
    end
  end
  foreach (timing.aw_starts[i]) begin
    if (timing.aw_starts[i] >= address_cut && timing.aw_starts[i] <= last) begin
      tb_fail($sformatf("%s on edge %0d: a field burst starts in cycle %0d", name, abort_edge,
                        timing.aw_starts[i]));
    end
  end
  foreach (timing.record_rises[i]) begin
    if (timing.record_rises[i] >= record_cut && timing.record_rises[i] <= last) begin
      tb_fail($sformatf("%s on edge %0d: TVALID rises for a record in cycle %0d", name, abort_edge,
                        timing.record_rises[i]));
    end
  end
endfunction

// A one-CTU job ends with its last beat and last B released on one edge under random read
// latency, ARREADY and TREADY, and the job queued behind it starts on the second edge after the
// done. An ABORT naming the queued job completes offset edges after that start S: before or on
// S it stops nothing, on S + 1 it stops the job with the cutoff a cycle late, and after that it
// stops it as usual. The first run aborts at S + 9 and measures the lag of the done.
task events_queued_start(int offset);
  tme_job first = new_job(64, 64);
  tme_job next = new_job(128, 64);
  bit measure = events_done_lag < 0;
  bit stops = offset >= 1;
  string name = $sformatf("ABORT at S%s%0d of a queued job", offset < 0 ? "" : "+", offset);
  longint first_push;
  longint next_push;
  longint release_edge;
  longint done_edge;
  longint start_edge;
  longint abort_edge;
  longint drain_end;
  longint next_end;
  longint next_done;
  longint next_start;
  longint edges[$];
  int unsigned last_b;
  logic [31:0] data;
  logic [31:0] cycles;
  logic [31:0] status;
  bit slverr;

  fill_moving(first);
  fill_moving(next);
  dram_busy();
  sink.ready_pct = 40;
  timing_clear_status();
  apb_write(RegIntEnable, measure ? (1 << IntDone) | (1 << IntAbortDone) : 1 << IntAbortDone);
  hold_job_end(first);
  last_b = dram.b_hold_index;
  timing_push(first, first_push);
  timing_push(next, next_push);
  events_wait_held(name);

  // The sink takes the held beat on the release edge only if TREADY is not drawn at random there
  sink.ready_pct = 100;
  release_edge = bench.cycle + 10;
  sink.release_cycle = release_edge;
  dram.b_release_cycle = release_edge;

  // The done of the job ahead, seen on irq_o once, then taken from the lag
  if (measure) begin
    timing.irq_rise(release_edge, release_edge + 2, "done of the job ahead", done_edge);
    events_done_lag = done_edge - release_edge;
    timing_send('{timing_request(1, RegIntStatus, 1 << IntDone)}, edges);
    timing.irq_on(edges[0], 0, "INT_STATUS clear of done", done_edge + 1);
  end else begin
    done_edge = release_edge + events_done_lag;
  end
  start_edge = done_edge + 2;
  abort_edge = start_edge + offset;
  timing_at(abort_edge, 1, RegAbort, next.tag, data, slverr);
  if (slverr) tb_fail($sformatf("%s: PSLVERR", name));
  timing_at(abort_edge + 2 + timing_read_delay, 0, RegStatus, '0, status, slverr);

  // The job ahead ended on the release edge, and CYCLES puts its done where it was expected
  while (timing.count(timing.records, first.tag) < 1 || dram.b_cycles.size() <= last_b) begin
    @(bench.tick);
  end
  release_job_end();
  sink.ready_pct = 40;
  if (timing.record_edge[first.tag] != release_edge || dram.b_cycles[last_b] != release_edge) begin
    tb_fail($sformatf("%s: last beat on edge %0d and last B on %0d, meant %0d", name,
                      timing.record_edge[first.tag], dram.b_cycles[last_b], release_edge));
  end
  apb_read(RegCycles, cycles);
  apb_read_check(RegDoneInfo, {16'h0, 16'(first.tag)});
  if (first_push + timing_latency + longint'(cycles) != done_edge) begin
    tb_fail($sformatf("%s: the job ahead started on edge %0d and set done on edge %0d, expected %0d",
                      name, first_push + timing_latency, first_push + timing_latency + cycles,
                      done_edge));
  end

  if (!stops) begin
    // Abort-done on the write's own edge, and the job runs whole from S with no drain shown
    timing.check_value($sformatf("%s: STATUS on edge A+2", name), status,
                       {16'(next.tag), 16'h0001}, 32'hFFFF_003F);
    timing.irq_on(abort_edge, 1, name, done_edge);
    apb_read_check(RegAbortInfo, {16'h0, 16'(next.tag)});
    timing_clear_status();
    apb_write(RegIntEnable, 1 << IntDone);
    timing_job_end(next, RegDoneInfo, {16'h0, 16'(next.tag)}, '1, next_end, next_done);
    timing_start_of(next, next_done, next_start);
    timing.checks++;
    if (next_start != start_edge) begin
      tb_fail($sformatf("%s: the queued job started on edge %0d, the done ahead gives %0d", name,
                        next_start, start_edge));
    end
  end else begin
    // Cutoff a cycle late for the write on the edge after the start
    bit late = abort_edge == start_edge + 1;
    events_abort_done(abort_edge, name, drain_end);
    timing.check_value($sformatf("%s: STATUS on edge A+2 (abort-done on A+%0d)", name,
                                 drain_end - abort_edge), status,
                       abort_edge + 2 < drain_end ? {16'(next.tag), 16'h0003} : 32'h0,
                       32'hFFFF_003F);
    timing.wait_for(drain_end + 200);
    events_check_cut(name, abort_edge, abort_edge + 2 + late, abort_edge + 3 + late,
                     drain_end + 200);
    if (timing.reads_open != 0 || timing.writes_open != 0 || timing.beats_owed != 0 ||
        timing.record_beat != 0) begin
      tb_fail($sformatf("%s: %0d reads, %0d writes, %0d W beats and %0d record beats open", name,
                        timing.reads_open, timing.writes_open, timing.beats_owed,
                        timing.record_beat));
    end
    if (timing.last_response > drain_end || timing.last_beat > drain_end) begin
      tb_fail($sformatf("%s: abort-done on edge %0d, last response on %0d, last beat on %0d",
                        name, drain_end, timing.last_response, timing.last_beat));
    end
    apb_read(RegAbortInfo, data);
    timing.check_value($sformatf("%s: ABORT_INFO", name), data, {15'h0, 1'b1, 16'(next.tag)});
    apb_read_check(RegStatus, 0);
    next.aborted = data[16];
    $display("%s: ABORT on edge %0d, abort-done on edge %0d", name, abort_edge, drain_end);
  end
  $display("%s: done ahead on edge %0d (release + %0d), start on %0d, ABORT on %0d, %s", name,
           done_edge, events_done_lag, start_edge, abort_edge, stops ? "stopped" : "ran whole");
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  sink.ready_pct = 100;
  dram_plain();
  finish_job(next);
  if (!stops && next.records.size() != next.ctus()) tb_fail($sformatf("%s: records lost", name));
endtask

// An ABORT meeting the start of a job pushed into an idle engine, on the start edge S or
// before it, stops nothing, with random read latency and TREADY
task events_idle_start(int offset);
  tme_job job = new_job(128, 64);
  string name = $sformatf("ABORT at S%0d of an idle start", offset);
  longint push_edge;
  longint start_edge;
  longint end_edge;
  longint done_edge;
  logic [31:0] data;
  logic [31:0] status;
  bit slverr;
  fill_moving(job);
  dram_busy();
  sink.ready_pct = 40;
  timing_clear_status();
  apb_write(RegIntEnable, 1 << IntAbortDone);
  timing_push(job, push_edge);
  timing_at(push_edge + timing_latency + offset, 1, RegAbort, job.tag, data, slverr);
  if (slverr) tb_fail($sformatf("%s: PSLVERR", name));
  timing_at(push_edge + timing_latency + offset + 2 + timing_read_delay, 0, RegStatus, '0, status,
            slverr);
  timing.irq_on(push_edge + timing_latency + offset, 1, name, push_edge);
  apb_read_check(RegAbortInfo, {16'h0, 16'(job.tag)});
  timing_clear_status();
  apb_write(RegIntEnable, 1 << IntDone);
  timing_job_end(job, RegDoneInfo, {16'h0, 16'(job.tag)}, '1, end_edge, done_edge);
  timing_start_of(job, done_edge, start_edge);
  timing.checks++;
  if (start_edge != push_edge + timing_latency) begin
    tb_fail($sformatf("%s: started on edge %0d, the start latency gives %0d", name, start_edge,
                      push_edge + timing_latency));
  end
  timing.check_value($sformatf("%s: STATUS on edge S%s%0d", name, offset + 2 < 0 ? "" : "+",
                               offset + 2), status,
                     offset + 2 >= 0 ? {16'(job.tag), 16'h0001} : 32'h0000_0004, 32'hFFFF_003F);
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  sink.ready_pct = 100;
  dram_plain();
  finish_job(job);
  if (job.records.size() != job.ctus()) tb_fail($sformatf("%s: records lost", name));
endtask

// STATUS, SHADOW and ABORT_INFO through an abort drain that the next job's push overlaps, with
// ABORT writes all along. A read completing on edge C shows the registers as edge C - 2 left
// them, so each read is judged against the phase of that edge, with A the edge of the ABORT and
// D the edge of abort-done:
//
//   before A            the job running
//   A and A + 1         the job running or draining
//   A + 2 to D - 1      the job draining
//   D and D + 1         idle, SHADOW and the tag zero, the next job queued
//   from D + 2          the next job running
//
// ABORT writes after A up to D are refused with PSLVERR, and those from D + 1 are accepted and
// stop nothing. ABORT_INFO shows the stop from D on, and not before.

function logic [31:0] events_shadow(tme_job job, int unsigned addr);
  case (addr - RegShadow)
    'h00: return job.size_word();
    'h04: return job.ctrl_word();
    'h0C: return job.budget;
    'h10: return job.src_base;
    'h38: return job.fout_base;
    default: return 0;
  endcase
endfunction

task events_drain_overlap(bit mid_record);
  tme_job job = new_job(192, 128);
  tme_job next = new_job(128, 64);
  string name = $sformatf("drain %s under the next push", mid_record ? "mid-record" : "mid-search");
  tme_access_t log[$];
  tme_apb_request requests[$];
  longint edges[$];
  longint push_edge;
  longint abort_edge;
  longint push_done;
  longint drain_end = -1;
  longint snap_edge = -1;
  longint accepted = -1;
  int snap_reads;
  int snap_writes;
  int snap_beats;
  int unsigned snap_record_beat;
  longint snap_response;
  longint snap_beat;
  int unsigned phase_reads[5];
  int unsigned refused = 0;
  logic [31:0] data;

  fill_moving(job);
  fill_moving(next);
  dram.latency_min = 250;
  dram.latency_max = 400;
  dram.ar_ready_pct = 80;
  dram.interleave = 1;
  if (mid_record) sink.ready_pct = 50;
  timing_clear_status();
  apb_write(RegIntEnable, 1 << IntAbortDone);
  timing_push(job, push_edge);

  // Abort in mid-record, or just after a read is issued in mid-search
  if (mid_record) begin
    while (!(timing.record_tag == job.tag && timing.record_beat >= TbCfg.RecordBeats / 3)) begin
      @(timing.tick);
    end
  end else begin
    int unsigned count;
    while (timing.count(timing.records, job.tag) < 1) @(timing.tick);
    count = timing.ar_starts.size();
    while (timing.ar_starts.size() == count) @(timing.tick);
  end

  // Reads of the running job, the ABORT and a second one right behind it
  requests = '{
      timing_request(0, RegStatus),
      timing_request(0, RegShadow + 'h04),
      timing_request(1, RegAbort, job.tag),
      timing_request(1, RegAbort, job.tag),
      timing_request(0, RegStatus)
  };
  timing_send(requests, edges);
  foreach (requests[i]) begin
    log.push_back('{edges[i], requests[i].addr, requests[i].write, requests[i].wdata,
                    requests[i].rdata, requests[i].slverr});
  end
  abort_edge = edges[2];

  // The state on the edge of abort-done, before the next job can issue anything
  fork
    begin
      while (timing.irq_rise_after(abort_edge - 1) < 0) @(timing.tick);
      snap_edge = timing.sampled_edge;
      snap_reads = timing.reads_open;
      snap_writes = timing.writes_open;
      snap_beats = timing.beats_owed;
      snap_record_beat = timing.record_beat;
      snap_response = timing.last_response;
      snap_beat = timing.last_beat;
    end
  join_none

  // The next job pushed during the drain, and an ABORT naming it
  timing.watched.push_back(next);
  push_job(next);
  timing.sync();
  push_done = timing.last_access(RegPush, 1);
  requests = '{timing_request(1, RegAbort, next.tag), timing_request(0, RegStatus)};
  timing_send(requests, edges);
  foreach (requests[i]) begin
    log.push_back('{edges[i], requests[i].addr, requests[i].write, requests[i].wdata,
                    requests[i].rdata, requests[i].slverr});
  end

  // Reads and ABORT writes until the next job has run a while
  while (drain_end < 0 || timing.sampled_edge < drain_end + 30) begin
    requests = '{
        timing_request(0, RegStatus),
        timing_request(0, RegShadow + 'h00),
        timing_request(0, RegStatus),
        timing_request(1, RegAbort, job.tag),
        timing_request(0, RegStatus),
        timing_request(0, RegAbortInfo),
        timing_request(0, RegStatus),
        timing_request(0, RegShadow + 'h10)
    };
    timing_send(requests, edges);
    foreach (requests[i]) begin
      log.push_back('{edges[i], requests[i].addr, requests[i].write, requests[i].wdata,
                      requests[i].rdata, requests[i].slverr});
    end
    drain_end = timing.irq_rise_after(abort_edge - 1);
    if (timing.sampled_edge > abort_edge + 200_000) $fatal(1, "%s: no abort-done", name);
  end

  // The drain at the ports
  timing.checks += 2;
  if (snap_edge != drain_end + 1) begin
    tb_fail($sformatf("%s: state taken on edge %0d for abort-done on edge %0d", name, snap_edge,
                      drain_end));
  end
  if (snap_reads != 0 || snap_writes != 0 || snap_beats != 0 || snap_record_beat != 0) begin
    tb_fail($sformatf("%s: %0d reads, %0d writes, %0d W beats and %0d record beats open at abort-done",
                      name, snap_reads, snap_writes, snap_beats, snap_record_beat));
  end
  if (snap_response > drain_end || snap_beat > drain_end) begin
    tb_fail($sformatf("%s: abort-done on edge %0d, last response on %0d, last beat on %0d", name,
                      drain_end, snap_response, snap_beat));
  end
  events_check_cut(name, abort_edge, abort_edge + 2, abort_edge + 3, drain_end + 2);
  if (push_done + 22 >= drain_end + 2 || log[3].at > drain_end - 2) begin
    tb_fail($sformatf("%s: the drain ended on edge %0d, too soon after the ABORT on %0d and the push on %0d",
                      name, drain_end, abort_edge, push_done));
  end

  // Every access against the phase it shows
  foreach (log[i]) begin
    tme_access_t access = log[i];
    longint shown = access.at - timing_read_delay;
    if (access.write && access.at == abort_edge) begin
      timing.check_value($sformatf("%s: PSLVERR of the ABORT", name), access.slverr, 0);
    end else if (access.write) begin
      if (access.at <= drain_end) begin
        refused++;
        timing.check_value($sformatf("%s: PSLVERR of an ABORT on edge D%0d", name,
                                     access.at - drain_end), access.slverr, 1);
      end else begin
        timing.check_value($sformatf("%s: PSLVERR of an ABORT on edge D+%0d", name,
                                     access.at - drain_end), access.slverr, 0);
        if (accepted < 0) accepted = access.at;
      end
    end else if (access.addr == RegAbortInfo) begin
      logic [31:0] stopped = {15'h0, 1'b1, 16'(job.tag)};
      timing.checks++;
      if (shown >= drain_end) begin
        logic [31:0] expected = {15'h0, !(accepted >= 0 && accepted <= shown), 16'(job.tag)};
        timing.check_value($sformatf("%s: ABORT_INFO read on edge %0d (D+%0d)", name, access.at,
                                     access.at - drain_end), access.rdata, expected);
      end else if (access.rdata == stopped) begin
        tb_fail($sformatf("%s: ABORT_INFO read on edge %0d shows the stop on edge D%0d", name,
                          access.at, shown - drain_end));
      end
    end else begin
      bit status = access.addr == RegStatus;
      logic [31:0] running = status ? {16'(job.tag), 11'h0, 3'(shown >= push_done), 2'b01} :
          events_shadow(job, access.addr);
      logic [31:0] draining = status ? running | 2'b10 : running;
      logic [31:0] idle = status ? {27'h0, 3'd1, 2'b00} : 0;
      logic [31:0] started = status ? {16'(next.tag), 16'h0001} : events_shadow(next, access.addr);
      logic [31:0] mask = status ? 32'hFFFF_003F : '1;
      bit ok;
      int phase;
      if (shown < abort_edge) begin
        phase = 0;
        ok = (access.rdata & mask) == running;
      end else if (shown < abort_edge + 2) begin
        phase = 1;
        ok = (access.rdata & mask) == running || (access.rdata & mask) == draining;
      end else if (shown < drain_end) begin
        phase = 2;
        ok = (access.rdata & mask) == draining;
      end else if (shown < drain_end + 2) begin
        phase = 3;
        ok = (access.rdata & mask) == idle;
      end else begin
        phase = 4;
        ok = (access.rdata & mask) == started;
      end
      phase_reads[phase]++;
      timing.checks++;
      if (!ok) begin
        tb_fail($sformatf("%s: 0x%03h read 0x%08h on edge %0d, showing edge D%s%0d (ABORT on D%0d, PUSH on D%0d)",
                          name, access.addr, access.rdata, access.at, shown < drain_end ? "" : "+",
                          shown - drain_end, abort_edge - drain_end, push_done - drain_end));
      end
    end
  end
  $display("%s: ABORT on edge %0d, PUSH on %0d, abort-done on %0d, %0d ABORT writes refused",
           name, abort_edge, push_done, drain_end, refused);
  $display("  reads showing the running job %0d, the drain's start %0d, the drain %0d, idle %0d, the next job %0d",
           phase_reads[0], phase_reads[1], phase_reads[2], phase_reads[3], phase_reads[4]);
  if (phase_reads[0] == 0 || phase_reads[2] == 0 || phase_reads[4] == 0) begin
    tb_fail($sformatf("%s: too few reads in the drain and after it", name));
  end

  apb_write(RegIntEnable, 0);
  timing_clear_status();
  sink.ready_pct = 100;
  dram_plain();
  job.aborted = 1;
  finish_job(next);
  if (next.records.size() != next.ctus()) begin
    tb_fail($sformatf("%s: the next job sent %0d of %0d records", name, next.records.size(),
                      next.ctus()));
  end
endtask

// A write clearing a bit that completes on the edge on which its event sets it leaves it set.
// The event is a one-CTU job's end or its budget-stop record, with the last beat and the last B
// released on one edge, and the lag from there to the bit is measured by a run without the
// write unless it is known.
task events_clear_meets_set(int unsigned event_bit, inout longint lag);
  tme_job job = new_job(64, 64);
  string name = $sformatf("clear of %s on the edge that sets it",
                          event_bit == IntDone ? "done" : "budget stop");
  longint push_edge;
  longint release_edge;
  longint rise;
  longint edges[$];
  logic [31:0] data;
  bit slverr;
  if (event_bit == IntBudgetStop) job.budget = 50;
  fill_moving(job);
  timing_clear_status();
  apb_write(RegIntEnable, 1 << event_bit);
  hold_job_end(job);
  timing_push(job, push_edge);
  events_wait_held(name);
  release_edge = bench.cycle + 10;
  sink.release_cycle = release_edge;
  dram.b_release_cycle = release_edge;
  if (lag < 0) begin
    timing.irq_rise(release_edge, release_edge + 2, name, rise);
    lag = rise - release_edge;
  end else begin
    timing_at(release_edge + lag, 1, RegIntStatus, 1 << event_bit, data, slverr);
    timing.irq_on(release_edge + lag, 1, name, release_edge - 6);
    timing.irq_still(release_edge + lag + 1, release_edge + lag + 12, name);
    apb_read(RegIntStatus, data);
    timing.check_value($sformatf("%s: INT_STATUS", name), data, 1 << event_bit, 1 << event_bit);
  end
  timing_send('{timing_request(1, RegIntStatus, 1 << event_bit)}, edges);
  timing.irq_on(edges[0], 0, $sformatf("%s: a later clear", name), edges[0] - 2);
  release_job_end();
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  finish_job(job);
endtask

// Accesses on known edges around a drain's end. The drain waits for the last beat of the record
// under way, which the sink holds until a chosen edge, so abort-done falls a fixed lag after it
// and the accesses can be placed three edges apart from edge D + first. An ABORT entry is a write
// naming the job and every other entry a read. The run without accesses measures the lag. Each
// read is judged by the edge it shows, two before the one it completes on:
//
//   STATUS, SHADOW    the job draining through D - 1, zero from D
//   ABORT_INFO        the stop not shown through D - 1, shown from D until a write is accepted
//   INT_STATUS        abort-done clear through D - 1, set from D
//
// ABORT writes through D are refused with PSLVERR and change nothing, and those from D + 1 are
// accepted and stop nothing. STATUS is also read as the second edge after the ABORT left it,
// when it must show the drain.
function string events_register(int unsigned addr);
  case (addr)
    RegStatus: return "STATUS";
    RegAbort: return "ABORT";
    RegIntStatus: return "INT_STATUS";
    RegAbortInfo: return "ABORT_INFO";
    default: return $sformatf("SHADOW+0x%02h", addr - RegShadow);
  endcase
endfunction

task events_drain_end(int first, int unsigned addrs[$], inout longint lag);
  tme_job job = new_job(192, 64);
  string name = "drain waiting for a held last beat";
  longint push_edge;
  longint abort_edge;
  longint release_edge;
  longint drain_end;
  longint rise;
  longint accepted = -1;
  longint edges[$];
  tme_apb_request requests[$];
  logic [31:0] data;
  bit slverr;
  if (addrs.size() > 0) begin
    name = $sformatf("from D%s%0d:", first < 0 ? "" : "+", first);
    foreach (addrs[i]) name = {name, " ", events_register(addrs[i])};
  end
  fill_moving(job);
  dram.latency_min = 20;
  dram.latency_max = 90;
  timing_clear_status();
  apb_write(RegIntEnable, 1 << IntAbortDone);
  sink.hold_beat = TbCfg.RecordBeats - 1;
  sink.release_cycle = 0;
  sink.held_cycle = 0;
  timing_push(job, push_edge);
  while (sink.held_cycle == 0) @(bench.tick);
  timing_send('{timing_request(1, RegAbort, job.tag)}, edges);
  abort_edge = edges[0];
  release_edge = abort_edge + 300;
  sink.release_cycle = release_edge;

  // The drain shown by the second edge after the ABORT
  timing_at(abort_edge + 2 + timing_read_delay, 0, RegStatus, '0, data, slverr);
  timing.check_value($sformatf("%s: STATUS on edge A+2", name), data, {16'(job.tag), 16'h0003},
                     32'hFFFF_003F);

  if (lag < 0) begin
    events_abort_done(abort_edge, name, drain_end);
    lag = drain_end - release_edge;
  end else begin
    drain_end = release_edge + lag;
    foreach (addrs[i]) begin
      requests.push_back(timing_request(addrs[i] == RegAbort, addrs[i],
                                        addrs[i] == RegAbort ? job.tag : 0));
    end
    timing.wait_for(drain_end + first - 3);
    timing_send(requests, edges);
    if (edges[0] != drain_end + first) begin
      tb_fail($sformatf("%s: the first access completed on edge %0d, meant %0d", name, edges[0],
                        drain_end + first));
    end
    timing.irq_rise(abort_edge, drain_end, name, rise);
    timing.checks++;
    if (rise != drain_end) begin
      tb_fail($sformatf("%s: abort-done on edge %0d, the held beat gives %0d", name, rise,
                        drain_end));
    end

    // Every access against the edge it completes on or shows
    foreach (requests[i]) begin
      longint shown = edges[i] - timing_read_delay;
      bit ended = shown >= drain_end;
      string what = $sformatf("%s: %s on edge D%s%0d", name, events_register(addrs[i]),
                              edges[i] < drain_end ? "" : "+", edges[i] - drain_end);
      if (requests[i].write) begin
        timing.check_value($sformatf("%s, PSLVERR", what), requests[i].slverr,
                           edges[i] <= drain_end);
        if (!requests[i].slverr && accepted < 0) accepted = edges[i];
      end else if (requests[i].slverr) begin
        tb_fail($sformatf("%s answered PSLVERR", what));
      end else begin
        case (addrs[i])
          RegStatus: begin
            timing.check_value(what, requests[i].rdata, ended ? 0 : {16'(job.tag), 16'h0003},
                               32'hFFFF_003F);
          end
          RegIntStatus: begin
            timing.check_value(what, requests[i].rdata, ended ? 1 << IntAbortDone : 0,
                               1 << IntAbortDone);
          end
          RegAbortInfo: begin
            logic [31:0] stopped = {15'h0, 1'b1, 16'(job.tag)};
            if (ended) begin
              timing.check_value(what, requests[i].rdata,
                                 {15'h0, !(accepted >= 0 && accepted <= shown), 16'(job.tag)});
            end else begin
              timing.checks++;
              if (requests[i].rdata == stopped) begin
                tb_fail($sformatf("%s: 0x%08h, the stop is shown before abort-done", what,
                                  requests[i].rdata));
              end
            end
          end
          default: begin
            timing.check_value(what, requests[i].rdata, ended ? 0 : events_shadow(job, addrs[i]));
          end
        endcase
      end
    end
    timing.wait_for(edges[$] + 6);
    apb_read(RegAbortInfo, data);
    timing.check_value($sformatf("%s: ABORT_INFO", name), data,
                       {15'h0, accepted < 0, 16'(job.tag)});
  end
  timing.checks++;
  if (timing.record_edge[job.tag] != release_edge) begin
    tb_fail($sformatf("%s: the held beat was taken on edge %0d, meant %0d", name,
                      timing.record_edge[job.tag], release_edge));
  end
  $display("%s: ABORT on edge %0d, last beat on %0d, abort-done on %0d", name, abort_edge,
           release_edge, drain_end);
  sink.hold_beat = -1;
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  dram_plain();
  job.aborted = 1;
  finish_job(job);
  apb_read_check(RegStatus, 0);
endtask

task test_spec_events();
  int offsets[5] = '{-1, 0, 1, 2, 3};
  longint budget_lag = -1;
  longint abort_lag = -1;
  int unsigned no_accesses[$];
  fork
    timing.run();
  join_none
  setup_tables();
  timing_measure_starts();

  // ABORT meeting the start of a job
  events_queued_start(9);
  foreach (offsets[i]) events_queued_start(offsets[i]);
  events_idle_start(-3);
  events_idle_start(-1);
  events_idle_start(0);

  // A clear meeting the set of its bit
  events_clear_meets_set(IntDone, events_done_lag);
  events_clear_meets_set(IntBudgetStop, budget_lag);
  events_clear_meets_set(IntBudgetStop, budget_lag);

  // Accesses at the end of a drain. The runs from D - 2 put one access on D + 1, which shows
  // D - 1, and those from D - 1 one on D + 2, which shows D.
  events_drain_end(0, no_accesses, abort_lag);
  events_drain_end(-2, '{RegAbort, RegAbort, RegAbortInfo, RegIntStatus}, abort_lag);
  events_drain_end(-1, '{RegAbort, RegAbort, RegAbortInfo, RegIntStatus}, abort_lag);
  events_drain_end(0, '{RegAbort, RegAbort, RegAbortInfo}, abort_lag);
  events_drain_end(-2, '{RegAbort, RegStatus, RegAbortInfo, RegShadow}, abort_lag);
  events_drain_end(-1, '{RegAbort, RegStatus, RegAbortInfo, RegShadow}, abort_lag);
  events_drain_end(0, '{RegAbort, RegAbortInfo, RegAbort, RegAbortInfo}, abort_lag);
  events_drain_end(-2, '{RegIntStatus, RegShadow + 'h04, RegStatus}, abort_lag);
  events_drain_end(-1, '{RegIntStatus, RegShadow + 'h04, RegAbortInfo}, abort_lag);
  events_drain_end(-2, '{RegShadow + 'h10, RegAbortInfo, RegIntStatus}, abort_lag);
  events_drain_end(-1, '{RegShadow + 'h10, RegAbortInfo, RegStatus}, abort_lag);
  events_drain_end(-2, '{RegStatus, RegIntStatus, RegShadow + 'h38}, abort_lag);
  events_drain_end(-1, '{RegStatus, RegIntStatus, RegShadow + 'h38}, abort_lag);

  // Registers across a drain. Reads land on the two idle edges at abort-done in about half of
  // the runs, so there are four.
  for (int n = 0; n < 4; n++) events_drain_overlap(n % 2);
  $display("events: %0d checks", timing.checks);
endtask
