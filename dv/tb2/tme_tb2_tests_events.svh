// Interrupt events, irq_o and the abort cutoff of each engine, edge by edge at the ports

tme_engine_monitor monitors[Engines];
// Edges from the last beat's handshake of a flagged record to its INT_STATUS bit
longint event_flag_lag = -1;
// A read returns the register as it was in its setup phase, so a read completing on edge C shows
// what edge C - 2 left
const int event_read_delay = 2;

function int unsigned window(int unsigned engine, int unsigned addr);
  return engine * WindowBytes + addr;
endfunction

function string event_name(int unsigned event_bit);
  case (event_bit)
    IntDone: return "done";
    IntMarked: return "marked";
    IntWriteError: return "write error";
    IntAbortDone: return "abort-done";
    IntBudgetStop: return "budget stop";
    default: return $sformatf("bit %0d", event_bit);
  endcase
endfunction

// Accesses to one window given to the requester at once, completing three edges apart
task window_send(int unsigned engine, bit write[$], int unsigned addr[$], logic [31:0] wdata[$],
                 output longint edges[$], output tme_apb_request requests[$]);
  requests.delete();
  foreach (addr[i]) requests.push_back(monitors[engine].request(write[i], window(engine, addr[i]),
                                                                wdata[i]));
  monitors[engine].send(requests, edges);
endtask

task window_write(int unsigned engine, int unsigned addr, logic [31:0] data, output longint at);
  longint edges[$];
  tme_apb_request requests[$];
  window_send(engine, '{1}, '{addr}, '{data}, edges, requests);
  at = edges[0];
endtask

task window_read_at(int unsigned engine, longint target, int unsigned addr,
                    output logic [31:0] data);
  bit slverr;
  monitors[engine].access_at(target, 0, window(engine, addr), '0, data, slverr);
  if (slverr) tb_fail($sformatf("%s: read of 0x%03h answered PSLVERR", engines[engine].name, addr));
endtask

// A frame whose tile on the engine is short and whose tile on the other engine is five CTU
// columns wide, so that the other engine stays busy through the event
function tme_frame event_frame(int unsigned engine, int unsigned rows, int unsigned columns);
  return moving_frame(64 * (columns + 5), 64 * rows, engine == 0 ? columns : 5);
endfunction

// Wait on the monitor's samples, giving up after a number of edges
task event_wait_records(int unsigned engine, tme_job job, int unsigned count, string what);
  longint limit = bench.cycle + 400_000;
  while (monitors[engine].count(monitors[engine].records, job.tag) < count) begin
    if (bench.cycle > limit) $fatal(1, "%s: no record after 400,000 edges", what);
    @(monitors[engine].tick);
  end
endtask

// One event of one engine while the other engine runs a longer job of the same picture: a
// flagged record or the job's end with the sink holding the last beat, or a write error. The
// bit must be clear while the beat waits and set, with irq_o risen on the same edge, within
// two edges of the handshake. Its info register is read as that second edge left it, and the
// other engine's registers and irq_o must show nothing of it. Once the lag of a budget stop is
// known, probe places an INT_STATUS read instead, on that many edges after the bit's edge.
task event_trial(int unsigned engine, int unsigned event_bit, int unsigned probe = 0);
  int unsigned other = 1 - engine;
  tme_frame frame = event_frame(engine, 1, 1);
  tme_job job = frame.jobs[engine];
  tme_job busy = frame.jobs[other];
  tme_engine target = engines[engine];
  tme_engine_monitor seen = monitors[engine];
  string name = $sformatf("%s %s", target.name, event_name(event_bit));
  bit held = event_bit != IntWriteError;
  bit probing = probe > 0;
  int unsigned errors = seen.error_b.size();
  int unsigned error_addr;
  int unsigned early = 0;
  logic [1:0] resp = engine == 0 ? AxiRespSlverr : AxiRespDecerr;
  logic [31:0] data;
  logic [31:0] probe_read;
  logic [31:0] other_done;
  logic [31:0] other_abort;
  longint first;
  longint release_edge;
  longint event_edge;
  longint rise;
  longint edges[$];
  tme_apb_request requests[$];

  // The event's stimulus
  case (event_bit)
    IntBudgetStop: job.budget = 50;
    IntMarked: begin
      int unsigned lo = job.src_base + 20 * job.src_stride + 64 * job.tile_first;
      target.dram.error_ranges.push_back('{lo, lo + 1, AxiRespSlverr});
    end
    IntWriteError: begin
      error_addr = job.fout_base + 2 * job.fout_stride + 64 * job.tile_first;
      target.dram.write_error_ranges.push_back('{error_addr, error_addr + 16, resp});
    end
    default: ;
  endcase

  // Both windows enable the bit, so that an event of the wrong engine would show on irq_o
  foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
  foreach (engines[e]) apb_write(e, RegIntEnable, 1 << event_bit);
  apb_read(other, RegDoneInfo, other_done);
  apb_read(other, RegAbortInfo, other_abort);
  if (held) begin
    target.sink.hold_beat = TbCfg.RecordBeats - 1;
    target.sink.release_cycle = 0;
    target.sink.held_cycle = 0;
  end
  seen.watched.push_back(job);
  monitors[other].watched.push_back(busy);
  push_job(other, busy);
  push_job(engine, job);
  first = bench.cycle;

  if (held) begin
    while (target.sink.held_cycle == 0) begin
      if (bench.cycle > first + 400_000) $fatal(1, "%s: the last beat was never offered", name);
      @(bench.tick);
    end
    if (!target.sink.held_tlast) tb_fail($sformatf("%s: the held beat has no TLAST", name));
    first = target.sink.held_cycle;
    release_edge = bench.cycle + 16;
    target.sink.release_cycle = release_edge;

    // Nothing is set while the last beat waits. The bit rising early would also show on irq_o.
    while (access_cycle + 7 < release_edge) begin
      apb_read(engine, RegIntStatus, data);
      if (data[event_bit] && early++ == 0) begin
        tb_fail($sformatf("%s: INT_STATUS 0x%08h on edge %0d, the last beat is taken on edge %0d",
                          name, data, access_cycle, release_edge));
      end
    end

    if (probing) begin
      if (event_bit != IntBudgetStop || event_flag_lag < 0) begin
        $fatal(1, "%s: a probe needs the lag of a budget stop", name);
      end
      window_read_at(engine, release_edge + event_flag_lag + probe, RegIntStatus, probe_read);
    end

    event_wait_records(engine, job, 1, name);
    event_edge = seen.record_edge[job.tag];
    if (event_edge != release_edge) begin
      tb_fail($sformatf("%s: last beat taken on edge %0d, meant %0d", name, event_edge,
                        release_edge));
    end
    if (event_bit == IntDone) begin
      while (seen.count(seen.bursts, job.tag) < job.block_rows()) @(seen.tick);
      if (seen.burst_edge[job.tag] > event_edge) event_edge = seen.burst_edge[job.tag];
    end
  end else begin
    while (seen.error_b.size() == errors) begin
      if (bench.cycle > first + 400_000) $fatal(1, "%s: no error response", name);
      @(seen.tick);
    end
    event_edge = seen.error_b[$];
  end

  // The info register as the second edge after the event left it
  if (!probing) begin
    longint at = event_edge + 2 + event_read_delay;
    string what = $sformatf("%s on edge %0d", name, event_edge);
    case (event_bit)
      IntDone: begin
        window_read_at(engine, at, RegDoneInfo, data);
        seen.check_value($sformatf("%s: DONE_INFO", what), data, {16'h0, 16'(job.tag)});
      end
      IntWriteError: begin
        if (engine == 0) begin
          window_read_at(engine, at, RegErrAddr, data);
          seen.check_value($sformatf("%s: ERR_ADDR", what), data, error_addr);
        end else begin
          window_read_at(engine, at, RegErrInfo, data);
          seen.check_value($sformatf("%s: ERR_INFO", what), data,
                           {16'(job.tag), 10'h0, resp, 3'd5, 1'b1});
        end
      end
      default: begin
        window_read_at(engine, at, RegIntStatus, data);
        seen.check_value($sformatf("%s: INT_STATUS", what), data, 1 << event_bit, 1 << event_bit);
      end
    endcase
  end

  // The bit and irq_o
  seen.irq_rise(first, event_edge + 2, name, rise);
  if (rise >= 0 && rise < event_edge) begin
    tb_fail($sformatf("%s: irq_o rose on edge %0d, before the event on edge %0d", name, rise,
                      event_edge));
  end
  if (event_bit == IntBudgetStop && event_flag_lag < 0) begin
    event_flag_lag = rise - event_edge;
  end else if (probing) begin
    longint shown = release_edge + event_flag_lag + probe - event_read_delay;
    if (rise != release_edge + event_flag_lag) begin
      tb_fail($sformatf("%s: the bit came %0d edges after the last beat, before %0d", name,
                        rise - release_edge, event_flag_lag));
    end
    seen.check_value($sformatf("%s: INT_STATUS read on edge %0d, showing edge %0d (bit set on %0d)",
                               name, shown + event_read_delay, shown, rise), probe_read,
                     shown >= rise ? 1 << event_bit : 0, 1 << event_bit);
  end

  // The other engine, still running, shows nothing of it
  apb_read(other, RegStatus, data);
  seen.check_value($sformatf("%s: STATUS of %s", name, engines[other].name), data,
                   {16'(busy.tag), 16'h0001}, 32'hFFFF_0003);
  apb_read(other, RegIntStatus, data);
  seen.check_value($sformatf("%s: INT_STATUS of %s", name, engines[other].name), data, 0,
                   1 << event_bit);
  apb_read_check(other, RegDoneInfo, other_done);
  apb_read_check(other, RegAbortInfo, other_abort);
  apb_read_check(other, RegErrInfo, 0);
  apb_read_check(other, RegErrAddr, 0);

  // A clear in the other window leaves irq_o high, and one in the engine's window drops it
  window_send(other, '{1}, '{RegIntStatus}, '{1 << event_bit}, edges, requests);
  first = edges[0];
  window_send(engine, '{1}, '{RegIntStatus}, '{1 << event_bit}, edges, requests);
  seen.irq_still(first - 1, first + 1, $sformatf("%s cleared in the other window", name));
  seen.irq_on(edges[0], 0, $sformatf("%s cleared in its own window", name), first);
  foreach (engines[e]) apb_write(e, RegIntEnable, 0);
  $display("%s: event on edge %0d, irq_o on edge %0d, %s busy", name, event_edge, rise,
           engines[other].name);

  target.sink.hold_beat = -1;
  finish_job(engine, job, frame);
  finish_job(other, busy, frame);
  check_frame_field(frame);
  target.dram.error_ranges.delete();
  target.dram.write_error_ranges.delete();
  foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
endtask

// irq_o against the bits of both windows while both engines run: abort-done from ABORT writes
// that name no running job, with INT_ENABLE and INT_STATUS written in either window. Each write
// changes irq_o on its own edge exactly when it changes the OR of the two engines' outputs.
task irq_trial();
  tme_frame frame = event_frame(0, 1, 3);
  longint first;
  longint at;
  longint edges[$];
  tme_apb_request requests[$];
  logic [31:0] status[Engines];

  foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
  foreach (engines[e]) apb_write(e, RegIntEnable, 0);
  push_frame(frame);
  foreach (engines[e]) wait_busy(e);

  // Engine 0 alone
  first = monitors[0].sampled_edge;
  window_write(0, RegIntEnable, 1 << IntAbortDone, at);
  monitors[0].irq_still(first, at + 1, "engine 0 INT_ENABLE set over a clear bit");
  first = monitors[0].sampled_edge;
  window_send(0, '{1, 0, 0, 0}, '{RegAbort, RegAbortInfo, RegIntStatus, RegAbortInfo + WindowBytes},
              '{32'h3A10, 0, 0, 0}, edges, requests);
  monitors[0].irq_on(edges[0], 1, "engine 0 ABORT naming no running job", first);
  monitors[0].check_value("engine 0 ABORT_INFO behind the write", requests[1].rdata, 32'h3A10);
  monitors[0].check_value("engine 0 INT_STATUS behind the write", requests[2].rdata,
                          1 << IntAbortDone);
  monitors[0].check_value("engine 1 ABORT_INFO after engine 0's ABORT", requests[3].rdata, 0);

  // Engine 1's bit over engine 0's high output
  first = monitors[1].sampled_edge;
  window_send(1, '{1, 1, 0, 0}, '{RegIntEnable, RegAbort, RegIntStatus, RegAbortInfo},
              '{1 << IntAbortDone, 32'h3A11, 0, 0}, edges, requests);
  monitors[1].irq_still(first, edges[3] + 1, "engine 1 abort-done with engine 0's high");
  monitors[1].check_value("engine 1 INT_STATUS after its ABORT", requests[2].rdata,
                          1 << IntAbortDone);
  monitors[1].check_value("engine 1 ABORT_INFO after its ABORT", requests[3].rdata, 32'h3A11);

  // Clears and enables in either window
  first = monitors[0].sampled_edge;
  window_write(0, RegIntStatus, 1 << IntAbortDone, at);
  monitors[0].irq_still(first, at + 1, "engine 0 cleared with engine 1 high");
  first = monitors[1].sampled_edge;
  window_write(1, RegIntEnable, 0, at);
  monitors[1].irq_on(at, 0, "engine 1 INT_ENABLE cleared over its set bit", first);
  first = monitors[1].sampled_edge;
  window_write(1, RegIntEnable, 1 << IntAbortDone, at);
  monitors[1].irq_on(at, 1, "engine 1 INT_ENABLE set again", first);
  first = monitors[0].sampled_edge;
  window_write(0, RegIntEnable, 32'h7F, at);
  monitors[0].irq_still(first, at + 1, "engine 0 INT_ENABLE all ones over clear bits");
  first = monitors[1].sampled_edge;
  window_write(1, RegIntStatus, 32'h7F, at);
  monitors[1].irq_on(at, 0, "engine 1 INT_STATUS cleared", first);

  // Engine 0's enable and status against engine 1's output
  first = monitors[0].sampled_edge;
  window_send(0, '{1, 1, 1}, '{RegIntEnable, RegAbort, RegIntEnable},
              '{1 << IntAbortDone, 32'h3A12, 0}, edges, requests);
  monitors[0].irq_on(edges[1], 1, "engine 0 ABORT naming no running job again", first);
  monitors[0].irq_on(edges[2], 0, "engine 0 INT_ENABLE cleared over its set bit", edges[1] + 1);
  window_write(0, RegIntStatus, 32'h7F, at);

  // The ABORT writes stopped neither job
  foreach (engines[e]) begin
    apb_read(e, RegStatus, status[e]);
    monitors[e].check_value($sformatf("%s STATUS after ABORT writes naming no job",
                                      engines[e].name), status[e],
                            {16'(frame.jobs[e].tag), 16'h0001}, 32'hFFFF_0003);
    apb_write(e, RegIntEnable, 0);
  end
  finish_frame(frame);
  foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
endtask

// An abort of one engine in mid-search or in mid-record, with random read latency and ARREADY
// and, in mid-record, a random TREADY, while the other engine runs its own tile. On the aborted
// engine's ports no read or field burst starts from the second edge after the write and no
// record from the third, and abort-done follows the last response and the last beat. The other
// engine keeps sending records and ends whole.
task abort_trial(int unsigned engine, bit mid_record);
  int unsigned other = 1 - engine;
  tme_frame frame = event_frame(engine, 2, 3);
  tme_job job = frame.jobs[engine];
  tme_job busy = frame.jobs[other];
  tme_engine target = engines[engine];
  tme_engine_monitor seen = monitors[engine];
  string name = $sformatf("%s abort %s", target.name, mid_record ? "mid-record" : "mid-search");
  logic [31:0] other_abort;
  logic [31:0] data;
  logic [31:0] status;
  longint abort_edge;
  longint done_edge;
  longint address_cut;
  longint record_cut;
  longint edges[$];
  tme_apb_request requests[$];
  int unsigned later = 0;

  target.dram.latency_min = 20;
  target.dram.latency_max = 120;
  target.dram.ar_ready_pct = 70;
  if (mid_record) target.sink.ready_pct = 50;
  foreach (engines[e]) apb_write(e, RegIntStatus, 32'h7F);
  foreach (engines[e]) apb_write(e, RegIntEnable, 1 << IntAbortDone);
  apb_read(other, RegAbortInfo, other_abort);
  seen.watched.push_back(job);
  push_job(other, busy);
  push_job(engine, job);

  if (mid_record) begin
    while (!(seen.record_tag == job.tag && seen.record_beat >= TbCfg.RecordBeats / 2)) begin
      @(seen.tick);
    end
  end else begin
    int unsigned count;
    event_wait_records(engine, job, 1, name);
    seen.wait_for(seen.sampled_edge + 20 + rng.below(200));
    count = seen.ar_starts.size();
    while (seen.ar_starts.size() < count + 3) @(seen.tick);
  end
  window_send(engine, '{1}, '{RegAbort}, '{job.tag}, edges, requests);
  abort_edge = edges[0];
  if (requests[0].slverr) tb_fail($sformatf("%s: the ABORT write answered PSLVERR", name));
  address_cut = abort_edge + 2;
  record_cut = abort_edge + 3;
  window_read_at(engine, abort_edge + 2 + event_read_delay, RegStatus, status);

  // Abort-done, then a while for anything left on the ports
  done_edge = -1;
  while (done_edge < 0) begin
    @(seen.tick);
    done_edge = seen.irq_rise_after(abort_edge - 1);
    if (seen.sampled_edge > abort_edge + 200_000) $fatal(1, "%s: no abort-done", name);
  end
  seen.wait_for(done_edge + 200);

  foreach (seen.ar_starts[i]) begin
    if (seen.ar_starts[i] >= address_cut) begin
      tb_fail($sformatf("%s on edge %0d: a read burst starts in cycle %0d", name, abort_edge,
                        seen.ar_starts[i]));
    end
  end
  foreach (seen.aw_starts[i]) begin
    if (seen.aw_starts[i] >= address_cut) begin
      tb_fail($sformatf("%s on edge %0d: a field burst starts in cycle %0d", name, abort_edge,
                        seen.aw_starts[i]));
    end
  end
  foreach (seen.record_rises[i]) begin
    if (seen.record_rises[i] >= record_cut) begin
      tb_fail($sformatf("%s on edge %0d: TVALID rises for a record in cycle %0d", name, abort_edge,
                        seen.record_rises[i]));
    end
  end
  seen.checks += 3;
  if (seen.reads_open != 0 || seen.writes_open != 0 || seen.beats_owed != 0) begin
    tb_fail($sformatf("%s: %0d reads, %0d writes and %0d W beats open after abort-done", name,
                      seen.reads_open, seen.writes_open, seen.beats_owed));
  end
  if (seen.record_beat != 0) begin
    tb_fail($sformatf("%s: a record stopped after %0d beats", name, seen.record_beat));
  end
  if (seen.last_response > done_edge || seen.last_beat > done_edge) begin
    tb_fail($sformatf("%s: abort-done on edge %0d, last response on %0d, last beat on %0d", name,
                      done_edge, seen.last_response, seen.last_beat));
  end

  // Registers of both windows, STATUS showing the drain by the second edge after the write
  seen.check_value($sformatf("%s: STATUS on edge A+2 (abort-done on A+%0d)", name,
                             done_edge - abort_edge), status,
                   abort_edge + 2 < done_edge ? {16'(job.tag), 16'h0003} : 32'h0, 32'hFFFF_003F);
  apb_read_check(engine, RegAbortInfo, {15'h0, 1'b1, 16'(job.tag)});
  apb_read_check(engine, RegStatus, 0);
  apb_read_check(other, RegAbortInfo, other_abort);
  apb_read(other, RegIntStatus, data);
  seen.check_value($sformatf("%s: INT_STATUS of %s", name, engines[other].name), data, 0,
                   1 << IntAbortDone);
  window_write(engine, RegIntStatus, 1 << IntAbortDone, edges[0]);
  seen.irq_on(edges[0], 0, $sformatf("%s: abort-done cleared", name), done_edge + 1);
  foreach (engines[e]) apb_write(e, RegIntEnable, 0);
  $display("%s: ABORT on edge %0d, abort-done on edge %0d, %0d of %0d records", name, abort_edge,
           done_edge, seen.count(seen.records, job.tag), job.ctus());

  target.sink.ready_pct = 100;
  dram_plain(engine);
  job.aborted = 1;
  finish_job(engine, job, frame);
  finish_job(other, busy, frame);
  check_frame_field(frame);
  foreach (busy.records[r]) if (busy.records[r].last_cycle > done_edge) later++;
  seen.checks++;
  if (later == 0) tb_fail($sformatf("%s: %s sent no record after the drain", name,
                                    engines[other].name));
  if (job.records.size() == job.ctus()) tb_fail($sformatf("%s: the abort stopped no record", name));
endtask

task test_events();
  foreach (monitors[e]) monitors[e] = new(e);
  fork
    monitors[0].run();
    monitors[1].run();
  join_none
  setup_tables(program_small());
  foreach (engines[e]) dram_plain(e);

  irq_trial();

  // The first budget stop measures the flag's lag, and the next two read INT_STATUS as the edge
  // before the bit's and the bit's own edge left it
  event_trial(0, IntBudgetStop);
  event_trial(1, IntBudgetStop, 1);
  event_trial(0, IntBudgetStop, 2);
  foreach (engines[e]) begin
    event_trial(e, IntMarked);
    event_trial(e, IntDone);
    event_trial(e, IntWriteError);
  end
  abort_trial(0, 0);
  abort_trial(1, 1);

  // Reset again, for a second rise of RREADY and BREADY on both ports
  reset_block(6);
  monitors[0].wait_for(monitors[0].sampled_edge + 20);
  foreach (engines[e]) apb_read_check(e, RegId, IdValue);
  foreach (monitors[e]) begin
    if (monitors[e].reset_rises < 2) begin
      tb_fail($sformatf("%s: %0d reset releases seen, expected 2", engines[e].name,
                        monitors[e].reset_rises));
    end
  end
  $display("events: %0d and %0d checks, RREADY and BREADY high in %0d and %0d samples",
           monitors[0].checks, monitors[1].checks, monitors[0].ready_samples,
           monitors[1].ready_samples);
endtask
