// Timing rules of the interface checked at the ports, edge by edge

// Port monitor and what the tests measure with it
tme_port_monitor timing = new();
longint timing_latency = -1;
longint timing_first_read = -1;
longint timing_record_offset = -1;
// A read returns the register as it was in its setup phase, so a read completing on edge C shows
// what edge C - 2 left
const int timing_read_delay = 2;

// APB requests given to the requester at once, each write mirrored to the model
task timing_send(tme_apb_request requests[$], output longint edges[$]);
  timing.send(requests, edges);
  foreach (requests[i]) begin
    if (requests[i].write) begin
      tme_model_apb_write(requests[i].addr, requests[i].wdata);
      if (requests[i].slverr) tme_model_apb_refused();
    end
  end
endtask

function tme_apb_request timing_request(bit write, int unsigned addr, logic [31:0] wdata = '0);
  return timing.request(write, addr, wdata);
endfunction

// One access completing on the target edge
task timing_at(longint target, bit write, int unsigned addr, logic [31:0] wdata,
               output logic [31:0] rdata, output bit slverr);
  timing.access_at(target, write, addr, wdata, rdata, slverr);
  if (write) begin
    tme_model_apb_write(addr, wdata);
    if (slverr) tme_model_apb_refused();
  end
endtask

// A write, and a read that shows the register as the second edge after the write left it
task timing_write_read(int unsigned write_addr, logic [31:0] wdata, int unsigned read_addr,
                       output longint edges[$]);
  logic [31:0] rdata;
  bit slverr;
  timing_send('{timing_request(1, write_addr, wdata)}, edges);
  timing_at(edges[0] + 2 + timing_read_delay, 0, read_addr, '0, rdata, slverr);
  edges.push_back(edges[0] + 2 + timing_read_delay);
endtask

task timing_push(tme_job job, output longint push_edge);
  timing.watched.push_back(job);
  push_job(job);
  timing.sync();
  push_edge = timing.last_access(RegPush, 1);
endtask

task timing_clear_status();
  apb_write(RegIntStatus, 32'h7F);
endtask

// The end of a job is the later of its last record's last beat and its last field write
// response. The info register is read so that it shows the register as edge end + 2 left it.
task timing_job_end(tme_job job, int unsigned info_addr, logic [31:0] expected, logic [31:0] mask,
                    output longint end_edge, output longint done_edge);
  int unsigned bursts = job.tile_count() * job.block_rows();
  logic [31:0] data;
  bit slverr;
  while (timing.count(timing.records, job.tag) < job.ctus() ||
         timing.count(timing.bursts, job.tag) < bursts) begin
    @(timing.tick);
  end
  end_edge = timing.record_edge[job.tag] > timing.burst_edge[job.tag] ?
      timing.record_edge[job.tag] : timing.burst_edge[job.tag];
  timing_at(end_edge + 2 + timing_read_delay, 0, info_addr, '0, data, slverr);
  timing.check_value($sformatf("job %0d ends on edge %0d, register 0x%03h on edge %0d", job.tag,
                          end_edge, info_addr, end_edge + 2), data, expected, mask);
  timing.irq_rise(end_edge, end_edge + 2, $sformatf("done of job %0d", job.tag), done_edge);
  $display("job %0d: ends on edge %0d, done on edge %0d", job.tag, end_edge, done_edge);
endtask

// Start edge of a job that has completed: CYCLES counts the edges after the start up to and
// including the one that set done, which irq_o shows
task timing_start_of(tme_job job, longint done_edge, output longint start_edge);
  logic [31:0] cycles;
  apb_read(RegCycles, cycles);
  start_edge = done_edge - longint'(cycles);
  $display("job %0d: started on edge %0d, done on edge %0d", job.tag, start_edge, done_edge);
endtask

// STEP reads that complete after the head edge and by edge last
function int unsigned timing_step_reads(longint head, longint last);
  int unsigned count = 0;
  foreach (timing.accesses[i]) begin
    if (!timing.accesses[i].write && timing.accesses[i].addr >= RegStep &&
        timing.accesses[i].addr < RegStep + 'h400 && timing.accesses[i].at > head &&
        timing.accesses[i].at <= last) begin
      count++;
    end
  end
  return count;
endfunction

// Last edge on which validation may end for a job that reached the head on edge head: the
// latest edge v with v <= head + 22 + (STEP reads completed after head and by v). The STEP reads
// of these tests all end well before that edge, so it does not matter in which phase of its
// access a read takes the microcode store.
function longint timing_validation_limit(longint head);
  longint limit = head + 22;
  for (longint v = head + 22; v <= head + 22 + timing_step_reads(head, v) + 3; v++) begin
    if (v <= head + 22 + timing_step_reads(head, v)) limit = v;
  end
  return limit;
endfunction

// Start edge against validation: the job starts when its validation ends, or on the edge free
// (the second after the job ahead set done) if that is later
function void timing_check_start(tme_job job, longint start, longint head, longint free);
  longint limit = timing_validation_limit(head);
  longint low = free > head ? free : head;
  longint high = free > limit ? free : limit;
  timing.checks++;
  if (start < low || start > high) begin
    tb_fail($sformatf("job %0d at the head on edge %0d, free from edge %0d, %0d STEP reads: %s",
                      job.tag, head, free, timing_step_reads(head, start),
                      $sformatf("started on edge %0d, expected %0d to %0d", start, low, high)));
  end
endfunction

// Batch of STEP reads given to the model at once, checked against what was written
task timing_step_burst(int unsigned count);
  tme_apb_request requests[$];
  longint edges[$];
  tme_program steps = program_small();
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned word = (i % 2) ? 128 + i : i % 4;
    requests.push_back(timing_request(0, RegStep + 4 * word));
  end
  timing_send(requests, edges);
  foreach (requests[i]) begin
    int unsigned word = (requests[i].addr - RegStep) / 4;
    logic [31:0] expected = 0;
    if (word < 2 * steps.size()) begin
      expected = word[0] ? steps[word/2].high_word() : steps[word/2].low_word();
    end
    if (requests[i].slverr) begin
      tb_fail($sformatf("STEP read 0x%03h answered PSLVERR", requests[i].addr));
    end
    timing.check_value($sformatf("STEP word 0x%03h", requests[i].addr), requests[i].rdata, expected);
  end
endtask

// Unaligned addresses are outside the map
task timing_unaligned();
  logic [31:0] data;
  logic [31:0] held;
  int unsigned words[$] = '{
      RegIntEnable,
      RegJobSize,
      RegJobBudget,
      RegSrcBase,
      RegTscale,
      RegLambda,
      RegLambda + 4 * 30,
      RegLambda + 4 * MaxQp,
      RegStep,
      RegStep + 4 * 3,
      RegStep + 64 * 15 + 8 * 7 + 4
  };
  int unsigned fixed[$] = '{RegId, RegBuild, RegStatus, RegRejectInfo};
  apb_write(RegIntEnable, (1 << IntDone) | (1 << IntWriteError));
  apb_write(RegJobSize, 32'h0080_0140);
  apb_write(RegJobBudget, 32'h0001_2345);
  apb_write(RegSrcBase, 32'h0012_3440);
  apb_write(RegTscale, 32'hFF00_0180);
  foreach (words[i]) begin
    for (int unsigned low = 1; low < 4; low++) begin
      apb_read(words[i], held);
      apb_write(words[i] + low, ~held, 1);
      apb_read(words[i] + low, data, 1);
      timing.check_value($sformatf("read of 0x%03h", words[i] + low), data, 0);
      apb_read(words[i], data);
      timing.check_value($sformatf("0x%03h after a write to 0x%03h", words[i], words[i] + low), data,
                    held);
    end
  end
  foreach (fixed[i]) begin
    for (int unsigned low = 1; low < 4; low++) begin
      apb_read(fixed[i] + low, data, 1);
      timing.check_value($sformatf("read of 0x%03h", fixed[i] + low), data, 0);
    end
  end

  // No push, no abort, and no clear through an unaligned PUSH, ABORT or INT_STATUS
  for (int unsigned low = 1; low < 4; low++) begin
    apb_write(RegPush + low, 1, 1);
    apb_write(RegAbort + low, 16'h0A00 + low, 1);
  end
  apb_read_check(RegStatus, 0);
  apb_read_check(RegIntStatus, 0);
  apb_read_check(RegAbortInfo, 0);
  apb_write(RegAbort, 16'h0A00);
  for (int unsigned low = 1; low < 4; low++) apb_write(RegIntStatus + low, 32'hFFFF_FFFF, 1);
  apb_read_check(RegIntStatus, 1 << IntAbortDone);
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  apb_read_check(RegIntStatus, 0);
endtask

// LAMBDA and STEP change only through APB writes, so at the ports the read rule means that a
// read right behind a write, whose setup phase follows the write's edge, returns the new value.
// Each word gets two values and then its own back.
task timing_table_reads();
  int unsigned words[3] = '{RegLambda + 4 * 30, RegStep + 64 * 15 + 8 * 7,
                            RegStep + 64 * 15 + 8 * 7 + 4};
  logic [31:0] values[3][2] = '{
      '{32'h0000_A5C3, 32'h0000_5A3C},
      '{32'h00C3_5A29, 32'h003C_A516},
      '{32'h0012_3456, 32'h0021_4365}
  };
  foreach (words[i]) begin
    tme_apb_request requests[$];
    longint edges[$];
    logic [31:0] held;
    apb_read(words[i], held);
    requests = '{
        timing_request(1, words[i], values[i][0]),
        timing_request(0, words[i]),
        timing_request(1, words[i], values[i][1]),
        timing_request(0, words[i]),
        timing_request(1, words[i], held),
        timing_request(0, words[i])
    };
    timing_send(requests, edges);
    for (int n = 0; n < 3; n++) begin
      logic [31:0] written = n < 2 ? values[i][n] : held;
      if (requests[2*n].slverr) tb_fail($sformatf("write of 0x%03h answered PSLVERR", words[i]));
      timing.check_value($sformatf("0x%03h read on edge %0d behind its write on edge %0d", words[i],
                                   edges[2*n+1], edges[2*n]), requests[2*n+1].rdata, written);
    end
  end
endtask

// irq_o against INT_STATUS and INT_ENABLE, with an ABORT that stops nothing as the event. The
// event sets abort-done on the edge that completes the write, so irq_o must rise on that edge.
task timing_interrupt_lines();
  longint edges[$];
  longint first;
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntEnable, 1 << IntAbortDone)}, edges);
  timing.irq_still(first, edges[0] + 1, "INT_ENABLE set with INT_STATUS clear");

  // Set by the event. ABORT_INFO and INT_STATUS are read right behind the write, which shows
  // them as the first edge after it left them.
  first = timing.sampled_edge;
  timing_send('{
              timing_request(1, RegAbort, 32'h0B11),
              timing_request(0, RegAbortInfo),
              timing_request(0, RegIntStatus)
              }, edges);
  timing.irq_on(edges[0], 1, "ABORT write stopping nothing", first);
  timing.check_value($sformatf("ABORT_INFO read on edge %0d after the write on edge %0d", edges[1],
                          edges[0]), timing.accesses[$-1].rdata, 32'h0000_0B11);
  timing.check_value($sformatf("INT_STATUS read on edge %0d after the write on edge %0d", edges[2],
                          edges[0]), timing.accesses[$].rdata, 1 << IntAbortDone);

  // Cleared by a write of one
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntStatus, 1 << IntAbortDone)}, edges);
  timing.irq_on(edges[0], 0, "INT_STATUS clear of abort-done", first);

  // Disabled: the event sets the bit and irq_o stays low
  first = timing.sampled_edge;
  timing_send('{
              timing_request(1, RegIntEnable, 0),
              timing_request(1, RegAbort, 32'h0B22),
              timing_request(0, RegIntStatus)
              }, edges);
  timing.irq_still(first, edges[2] + 1, "abort-done set with INT_ENABLE clear");
  timing.check_value("INT_STATUS with abort-done disabled", timing.accesses[$].rdata, 1 << IntAbortDone);

  // Enabled and disabled over the set bit
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntEnable, 1 << IntAbortDone)}, edges);
  timing.irq_on(edges[0], 1, "INT_ENABLE set over a set bit", first);
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntEnable, 1 << IntWriteError)}, edges);
  timing.irq_on(edges[0], 0, "INT_ENABLE cleared over a set bit", first);
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntEnable, 32'h7F)}, edges);
  timing.irq_on(edges[0], 1, "INT_ENABLE set again", first);
  first = timing.sampled_edge;
  timing_send('{timing_request(1, RegIntStatus, 32'h7F)}, edges);
  timing.irq_on(edges[0], 0, "INT_STATUS cleared with every bit enabled", first);
  apb_write(RegIntEnable, 0);
endtask

// A job pushed into an empty queue with the engine idle. STATUS is read so that it shows the
// edge from_start after the job's start, or with at_limit the last edge on which validation may
// end. The start is taken as push + 22 until the latency is known. Before the start STATUS shows
// the job queued, and from the start edge on it shows the job running.
task timing_idle_job(int unsigned info_addr, int unsigned steps, bit at_limit, int from_start,
                     output longint latency);
  tme_job job = new_job(64, 64);
  longint push_edge;
  longint end_edge;
  longint done_edge;
  longint start_edge;
  longint limit;
  longint read_edge;
  longint shown;
  logic [31:0] status;
  logic [31:0] expected;
  bit slverr;
  fill_moving(job);
  apb_write(RegIntEnable, 1 << IntDone);
  timing_push(job, push_edge);
  if (steps > 0) timing_step_burst(steps);
  limit = timing_validation_limit(push_edge);
  if (at_limit) shown = limit;
  else shown = push_edge + (timing_latency >= 0 ? timing_latency : 22) + from_start;
  read_edge = shown + timing_read_delay;
  timing_at(read_edge, 0, RegStatus, '0, status, slverr);

  expected = info_addr == RegDoneInfo ? {16'h0, 16'(job.tag)} : 1 << IntDone;
  timing_job_end(job, info_addr, expected, '1, end_edge, done_edge);
  timing_start_of(job, done_edge, start_edge);
  timing_check_start(job, start_edge, push_edge, 0);
  foreach (timing.ar_starts[i]) begin
    if (timing.ar_starts[i] > push_edge && timing_first_read < 0) begin
      timing_first_read = timing.ar_starts[i] - start_edge;
    end
    if (timing.ar_starts[i] > push_edge && timing.ar_starts[i] <= start_edge) begin
      tb_fail($sformatf("job %0d: ARVALID rose in cycle %0d, before the start on edge %0d", job.tag,
                        timing.ar_starts[i], start_edge));
    end
  end

  // STATUS as its setup phase saw it
  timing.check_value($sformatf("STATUS of job %0d read on edge %0d, showing edge S%s%0d (limit S%s%0d)",
                               job.tag, read_edge, shown < start_edge ? "" : "+",
                               shown - start_edge, limit < start_edge ? "" : "+",
                               limit - start_edge), status,
                     shown >= start_edge ? {16'(job.tag), 16'h0001} : 32'h0000_0004,
                     32'hFFFF_003F);
  latency = start_edge - push_edge;
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  finish_job(job);
endtask

// Rejected job in an idle engine: validation ends by push + 22 (plus STEP reads), and
// REJECT_INFO and INT_STATUS.rejected follow within two edges
task timing_rejected_job(int unsigned steps);
  tme_job job = new_job(64, 64);
  longint push_edge;
  longint limit;
  longint rise;
  logic [31:0] data;
  bit slverr;
  job.budget = 0;
  job.expect_reject = 1;
  job.expect_reason = RejBudget;
  apb_write(RegIntEnable, 1 << IntRejected);
  timing_push(job, push_edge);
  if (steps > 0) timing_step_burst(steps);
  limit = timing_validation_limit(push_edge) + 2;
  timing_at(limit + timing_read_delay, 0, RegRejectInfo, '0, data, slverr);
  timing.check_value($sformatf("REJECT_INFO of job %0d on edge %0d (pushed on edge %0d)", job.tag,
                          limit, push_edge), data, {12'h0, 4'(RejBudget), 16'(job.tag)});
  timing.irq_rise(push_edge, limit, $sformatf("rejection of job %0d", job.tag), rise);
  $display("job %0d: pushed on edge %0d, rejected by edge %0d (limit %0d), REJECT_INFO 0x%08h",
           job.tag, push_edge, rise, limit, data);
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  finish_job(job);
endtask

// One slow job, four queued behind it and a push that overflows. Each queued job reaches the
// head when the one ahead starts, and starts two edges after the one ahead sets done.
task timing_queue_chain();
  tme_program slow;
  tme_job chain[$];
  longint push_edges[$];
  longint edges[$];
  longint rise;
  longint free = 0;
  longint previous_start = 0;
  slow.push_back(step(SrcZero, 1, 24, 24, 0, 0, 0, 1));
  write_program(1, slow);
  apb_write(RegIntEnable, (1 << IntDone) | (1 << IntOverflow));
  for (int i = 0; i < 5; i++) begin
    tme_job job = new_job(i == 0 ? 128 : 64, 64);
    longint push_edge;
    job.program_index = i == 0 ? 1 : 0;
    fill_moving(job);
    timing_push(job, push_edge);
    chain.push_back(job);
    push_edges.push_back(push_edge);
  end

  // The staging set of the last job again, into a full queue; INT_STATUS is read right behind
  timing_write_read(RegPush, 1, RegIntStatus, edges);
  if (!timing.accesses[$-1].slverr) tb_fail("a push into a full queue came without PSLVERR");
  timing.check_value($sformatf("INT_STATUS on edge %0d after an overflow on edge %0d", edges[0] + 2,
                          edges[0]), timing.accesses[$].rdata, 1 << IntOverflow, 1 << IntOverflow);
  timing.irq_rise(edges[0], edges[0] + 2, "queue overflow", rise);
  $display("overflow: push on edge %0d, INT_STATUS.overflow on edge %0d", edges[0], rise);
  timing_send('{timing_request(1, RegIntStatus, 1 << IntOverflow)}, edges);
  timing.irq_on(edges[0], 0, "INT_STATUS clear of overflow", edges[0]);
  timing.checks++;
  if (chain[0].records.size() == chain[0].ctus()) tb_fail("the slow job ended before the overflow");

  foreach (chain[i]) begin
    longint end_edge;
    longint done_edge;
    longint start_edge;
    longint head;
    int unsigned info_addr = (i % 2) ? RegIntStatus : RegDoneInfo;
    logic [31:0] expected = (i % 2) ? 1 << IntDone : {16'h0, 16'(chain[i].tag)};
    timing_job_end(chain[i], info_addr, expected, '1, end_edge, done_edge);
    timing_start_of(chain[i], done_edge, start_edge);
    head = (i == 0 || push_edges[i] > previous_start) ? push_edges[i] : previous_start;
    timing_check_start(chain[i], start_edge, head, free);
    if (i > 0 && head + 22 >= free) begin
      tb_fail($sformatf("job %0d: the job ahead ended too soon to time the start", chain[i].tag));
    end
    free = done_edge + 2;
    previous_start = start_edge;
    timing_send('{timing_request(1, RegIntStatus, 1 << IntDone)}, edges);
    timing.irq_on(edges[0], 0, "INT_STATUS clear of done", edges[0]);
  end
  apb_write(RegIntEnable, 0);
  timing_clear_status();
  finish_job(chain[4]);
endtask

// A field write burst answered with an error. The info register is read as the second edge
// after the B handshake left it.
task timing_write_error(int unsigned info_addr, logic [1:0] resp);
  tme_job job = new_job(128, 64);
  longint push_edge;
  longint error_edge;
  longint rise;
  int unsigned errors = timing.error_b.size();
  int unsigned addr;
  logic [31:0] data;
  logic [31:0] expected;
  bit slverr;
  fill_moving(job);
  addr = job.fout_base + 2 * job.fout_stride + 64;
  dram.write_error_ranges.push_back('{addr, addr + 16, resp});
  apb_write(RegIntEnable, 1 << IntWriteError);
  timing_push(job, push_edge);
  while (timing.error_b.size() == errors) @(timing.tick);
  error_edge = timing.error_b[$];
  timing_at(error_edge + 2 + timing_read_delay, 0, info_addr, '0, data, slverr);
  expected = info_addr == RegErrAddr ? addr : {16'(job.tag), 10'h0, resp, 3'd5, 1'b1};
  timing.check_value($sformatf("register 0x%03h on edge %0d after a B error on edge %0d", info_addr,
                          error_edge + 2, error_edge), data, expected);
  timing.irq_rise(error_edge, error_edge + 2, "write error", rise);
  $display("write error: B on edge %0d, INT_STATUS on edge %0d, 0x%03h 0x%08h", error_edge, rise,
           info_addr, data);
  finish_job(job);
  dram.write_error_ranges.delete();
  apb_write(RegIntEnable, 0);
  timing_clear_status();
endtask

// ABORT aimed at one point of a job, then the drain checked at the ports
task timing_abort(int kind);
  string names[9] = '{
      "on the edge after the start",
      "two edges after the start",
      "three edges after the start",
      "four edges after the start",
      "mid-search",
      "mid-record, sink stalled",
      "mid-record, sink ready",
      "three edges before a record",
      "two edges before a record"
  };
  tme_job job = new_job(192, 128);
  longint push_edge;
  longint abort_edge;
  longint done_edge;
  longint address_cut;
  longint record_cut;
  longint start_edge;
  int unsigned held;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] draining;
  bit slverr;
  bit exception;
  longint edges[$];
  fill_moving(job);
  dram.latency_min = kind >= 6 ? 40 : 20;
  dram.latency_max = kind >= 6 ? 40 : 90;
  apb_write(RegIntEnable, 1 << IntAbortDone);
  timing_push(job, push_edge);
  start_edge = push_edge + timing_latency;

  case (kind)
    0, 1, 2, 3: timing_at(start_edge + 1 + kind, 1, RegAbort, job.tag, data, slverr);
    4: begin
      int unsigned count;
      while (timing.count(timing.records, job.tag) < 1) @(timing.tick);
      timing.wait_for(timing.sampled_edge + 20 + rng.below(200));
      count = timing.ar_starts.size();
      while (timing.ar_starts.size() < count + 3) @(timing.tick);
      apb_write(RegAbort, job.tag);
    end
    5: begin
      while (!(timing.record_tag == job.tag && timing.record_beat >= TbCfg.RecordBeats / 3)) begin
        @(timing.tick);
      end
      sink.ready_pct = 0;
      while (!(timing.t_valid && !timing.t_ready)) @(timing.tick);
      timing.wait_for(timing.sampled_edge + 10);
      apb_write(RegAbort, job.tag);
    end
    6: begin
      while (!(timing.record_tag == job.tag && timing.record_beat >= TbCfg.RecordBeats / 2)) begin
        @(timing.tick);
      end
      apb_write(RegAbort, job.tag);
      foreach (timing.record_rises[i]) begin
        if (timing.record_rises[i] > push_edge && timing_record_offset < 0) begin
          timing_record_offset = timing.record_rises[i] - push_edge;
        end
      end
    end

    // The first record of the job before, at the same fixed read latency, gives the cycle in
    // which TVALID would rise
    default: begin
      timing_at(push_edge + timing_record_offset - 3 + (kind - 7), 1, RegAbort, job.tag, data,
                slverr);
    end
  endcase
  timing.sync();
  abort_edge = timing.last_access(RegAbort, 1);

  // STATUS as the second edge after the write left it, judged once abort-done is known
  timing_at(abort_edge + 2 + timing_read_delay, 0, RegStatus, '0, status, slverr);
  if (kind == 5) begin
    timing.wait_for(abort_edge + 60);
    sink.ready_pct = 100;
  end

  // An ABORT completing on the edge after the start takes effect a cycle later. The start edge
  // is the push edge plus the start latency measured on the first jobs.
  exception = abort_edge == start_edge + 1;
  address_cut = abort_edge + 2 + exception;
  record_cut = abort_edge + 3 + exception;

  // Abort-done once every burst issued has its response and the record under way has ended
  done_edge = -1;
  while (done_edge < 0) begin
    @(timing.tick);
    foreach (timing.irq_edges[i]) begin
      if (timing.irq_edges[i] >= abort_edge && timing.irq_levels[i]) begin
        done_edge = timing.irq_edges[i];
      end
    end
    if (timing.sampled_edge > abort_edge + 200_000) begin
      tb_fail($sformatf("no abort-done within 200,000 edges of the ABORT on edge %0d", abort_edge));
      break;
    end
  end
  timing.wait_for(done_edge + 200);

  held = 0;
  foreach (timing.ar_starts[i]) begin
    if (timing.ar_starts[i] > abort_edge - 8 && timing.ar_starts[i] < address_cut) held++;
  end
  $display("abort %s: pushed on edge %0d, ABORT on edge %0d, abort-done on edge %0d", names[kind],
           push_edge, abort_edge, done_edge);
  $display("  %0d AR starts in the 8 cycles before the cut, %0d of %0d records", held,
           timing.count(timing.records, job.tag), job.ctus());
  foreach (timing.record_rises[i]) begin
    if (timing.record_rises[i] > push_edge) begin
      $display("  a record of the job rose in cycle %0d", timing.record_rises[i]);
    end
  end
  timing.checks += 6;
  foreach (timing.ar_starts[i]) begin
    if (timing.ar_starts[i] >= address_cut) begin
      tb_fail($sformatf("abort %s on edge %0d: a read burst starts in cycle %0d", names[kind],
                        abort_edge, timing.ar_starts[i]));
    end
  end
  foreach (timing.aw_starts[i]) begin
    if (timing.aw_starts[i] >= address_cut) begin
      tb_fail($sformatf("abort %s on edge %0d: a write burst starts in cycle %0d", names[kind],
                        abort_edge, timing.aw_starts[i]));
    end
  end
  foreach (timing.record_rises[i]) begin
    if (timing.record_rises[i] >= record_cut) begin
      tb_fail($sformatf("abort %s on edge %0d: TVALID rises for a record in cycle %0d", names[kind],
                        abort_edge, timing.record_rises[i]));
    end
  end
  if (timing.reads_open != 0 || timing.writes_open != 0 || timing.beats_owed != 0) begin
    tb_fail($sformatf("abort %s: %0d reads, %0d writes and %0d W beats open after abort-done",
                      names[kind], timing.reads_open, timing.writes_open, timing.beats_owed));
  end
  if (timing.record_beat != 0) begin
    tb_fail($sformatf("abort %s: a record stopped after %0d beats", names[kind],
                      timing.record_beat));
  end
  if (timing.last_response > done_edge || timing.last_beat > done_edge) begin
    tb_fail($sformatf("abort %s: abort-done on edge %0d, last response on %0d, last beat on %0d",
                      names[kind], done_edge, timing.last_response, timing.last_beat));
  end
  draining = abort_edge + 2 < done_edge ? {16'(job.tag), 16'h0003} : 32'h0;
  timing.check_value($sformatf("STATUS on edge A+2 of the abort %s (abort-done on A+%0d)",
                               names[kind], done_edge - abort_edge), status, draining,
                     32'hFFFF_003F);

  apb_read(RegAbortInfo, data);
  timing.check_value($sformatf("ABORT_INFO after the abort %s", names[kind]), data,
                {15'h0, 1'b1, 16'(job.tag)});
  apb_read_check(RegStatus, 0);
  timing_send('{timing_request(1, RegIntStatus, 1 << IntAbortDone)}, edges);
  timing.irq_on(edges[0], 0, "INT_STATUS clear of abort-done", edges[0]);
  apb_write(RegIntEnable, 0);
  job.aborted = data[16];
  finish_job(job);
  dram_plain(8);
endtask

// Jobs pushed into an idle engine, which measure its start latency. The second and third read
// STATUS as the edge before the start and the start edge left it.
task timing_measure_starts();
  longint latency[3];
  timing_idle_job(RegDoneInfo, 0, 1, 0, latency[0]);
  timing_latency = latency[0];
  timing_idle_job(RegIntStatus, 0, 0, -1, latency[1]);
  timing_idle_job(RegDoneInfo, 0, 0, 0, latency[2]);
  if (latency[1] != latency[0] || latency[2] != latency[0]) begin
    tb_fail($sformatf("idle starts took %0d, %0d and %0d edges, so aborts cannot be placed on them",
                      latency[0], latency[1], latency[2]));
  end
  $display("idle start latency %0d edges, first AR %0d cycles after the start", timing_latency,
           timing_first_read);
endtask

task test_spec_timing();
  longint latency;
  fork
    timing.run();
  join_none
  setup_tables();

  // APB map, the tables and the interrupt line
  timing_unaligned();
  timing_table_reads();
  timing_interrupt_lines();

  // Validation and done
  timing_measure_starts();
  timing_idle_job(RegDoneInfo, 8, 1, 0, latency);
  timing_rejected_job(0);
  timing_rejected_job(8);
  timing_queue_chain();

  // Write errors
  timing_write_error(RegErrAddr, AxiRespSlverr);
  timing_write_error(RegErrInfo, AxiRespDecerr);

  // Aborts through a job
  for (int kind = 0; kind < 9; kind++) timing_abort(kind);

  // Reset again, for a second rise of RREADY and BREADY
  reset_block(6);
  tme_model_reset();
  timing.wait_for(timing.sampled_edge + 20);
  apb_read_check(RegId, IdValue);
  if (timing.reset_rises < 2) begin
    tb_fail($sformatf("%0d reset releases seen, expected 2", timing.reset_rises));
  end
  $display("timing: %0d checks, RREADY and BREADY high in %0d samples over %0d reset releases",
           timing.checks, timing.ready_samples, timing.reset_rises);
endtask
