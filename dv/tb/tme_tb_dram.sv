// AXI4 slave memory on the shared image, with latency, reordering, errors and checks
module tme_tb_dram
  import tme_pkg::*;
  import tme_tb_pkg::*;
#(
    parameter int unsigned DataBits = 128,
    parameter type axi_req_t = axi128_req_t,
    parameter type axi_rsp_t = axi128_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     master_rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  localparam int unsigned Bytes = DataBits / 8;
  localparam int unsigned SizeCode = $clog2(Bytes);
  localparam int unsigned MaxBurstBytes = 512;
  localparam int unsigned NumIds = 1 << AxiIdBits;

  // Settings, errors and statistics shared with the tests. A testbench with several memory
  // models gives each its own state before the first clock edge.
  tme_dram_state state;

  initial if (state == null) state = bench.dram;

  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned beats;
    int unsigned beat;
    logic [1:0] resp;
    longint ready_cycle;
  } rd_burst_t;

  typedef struct {
    int unsigned addr;
    int unsigned beats;
    int unsigned id;
  } wr_burst_t;

  typedef struct {
    logic [DataBits-1:0] data;
    logic [Bytes-1:0] strb;
    logic last;
  } wr_beat_t;

  typedef struct {
    int unsigned id;
    int unsigned addr;
    logic [1:0] resp;
    longint ready_cycle;
  } b_resp_t;

  rd_burst_t rd_queue[NumIds][$];
  wr_burst_t aw_queue[$];
  wr_beat_t w_queue[$];
  b_resp_t b_queue[$];
  int current_id;
  longint cycle;

  logic ar_ready_q;
  logic aw_ready_q;
  logic w_ready_q;
  logic r_valid_q;
  logic [AxiIdBits-1:0] r_id_q;
  logic [DataBits-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic b_valid_q;
  logic [AxiIdBits-1:0] b_id_q;
  logic [1:0] b_resp_q;

  function automatic void reset_state();
    foreach (rd_queue[i]) rd_queue[i].delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    state.outstanding = 0;
    current_id = -1;
  endfunction

  function automatic logic [1:0] range_error(int unsigned addr, int unsigned bytes,
                                             const ref error_range_t ranges[$]);
    foreach (ranges[i]) begin
      if (addr < ranges[i].hi && addr + bytes > ranges[i].lo) return ranges[i].resp;
    end
    return AxiRespOkay;
  endfunction

  function automatic bit w_last_queued();
    foreach (w_queue[i]) if (w_queue[i].last) return 1;
    return 0;
  endfunction

  // Rising edges counted as the testbench top counts them, for the handshake log
  longint edge_count = 1;

  always @(posedge clk_i) edge_count <= edge_count + 1;

  // The response at the head of the queue is the one the test holds back
  function automatic bit b_held();
    return state.b_hold_index >= 0 && state.b_cycles.size() == state.b_hold_index &&
        (state.b_release_cycle == 0 || edge_count + 1 < state.b_release_cycle);
  endfunction

  function automatic int unsigned pick_latency();
    if (state.latency_max <= state.latency_min) return state.latency_min;
    return state.latency_min + $urandom_range(state.latency_max - state.latency_min);
  endfunction

  function automatic logic [DataBits-1:0] read_beat(int unsigned addr);
    logic [DataBits-1:0] data;
    for (int unsigned i = 0; i < Bytes / 8; i++) data[64*i+:64] = tb_mem_read64(addr + 8 * i);
    return data;
  endfunction

  // Address channel checks shared by AR and AW
  function automatic void check_ax(string name, axi_ax_t ax);
    int unsigned bytes = (ax.len + 1) * Bytes;
    if (ax.burst != AxiBurstIncr) begin
      $error("%s: burst type %0d is not INCR at 0x%08h", name, ax.burst, ax.addr);
      state.protocol_errors++;
    end
    if (ax.size != SizeCode) begin
      $error("%s: size %0d is not the bus width (%0d) at 0x%08h", name, ax.size, SizeCode, ax.addr);
      state.protocol_errors++;
    end
    if (ax.cache != 4'b0011 || ax.prot != 3'b000) begin
      $error("%s: cache %b prot %b, expected 0011 and 000 at 0x%08h", name, ax.cache, ax.prot,
             ax.addr);
      state.protocol_errors++;
    end
    if (bytes > MaxBurstBytes) begin
      $error("%s: %0d beats (%0d bytes) exceed %0d bytes at 0x%08h", name, ax.len + 1, bytes,
             MaxBurstBytes, ax.addr);
      state.protocol_errors++;
    end
    if ((ax.addr % 4096) + bytes - (ax.addr % Bytes) > 4096) begin
      $error("%s: burst at 0x%08h of %0d beats crosses a 4 KB boundary", name, ax.addr, ax.len + 1);
      state.protocol_errors++;
    end
  endfunction

  // AR channel
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
    end else begin
      ar_ready_q <= $urandom_range(99) < state.ar_ready_pct;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      cycle <= 0;
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Read address
      if (axi_req_i.ar_valid && ar_ready_q) begin
        automatic rd_burst_t burst;
        automatic axi_ax_t ar = axi_req_i.ar;
        automatic int unsigned bytes = (ar.len + 1) * Bytes;
        automatic int unsigned extra = 0;
        check_ax("AR", ar);
        if (state.check_access && state.layout != null && !state.layout.inside_region(
                ar.addr, bytes, 0
            )) begin
          $error("AR: read of %0d bytes at 0x%08h (ID %0d) lies outside every buffer", bytes,
                 ar.addr, ar.id);
          state.protocol_errors++;
        end
        burst.id = ar.id;
        burst.addr = ar.addr;
        burst.beats = ar.len + 1;
        burst.beat = 0;
        burst.resp = range_error(ar.addr, bytes, state.error_ranges);
        if (ar.addr + bytes > tb_mem_size()) burst.resp = AxiRespDecerr;
        for (int i = 0; i < state.timed_armed.size(); i++) begin
          if (state.timed_armed[i].id == ar.id) begin
            if (state.timed_armed[i].count == 0) begin
              burst.resp = state.timed_armed[i].resp;
              extra = state.timed_armed[i].extra_latency;
              state.timed_armed[i].lo = ar.addr;
              state.timed_armed[i].hi = ar.addr + bytes;
              state.timed_fired.push_back(state.timed_armed[i]);
              state.timed_armed.delete(i);
              break;
            end
            state.timed_armed[i].count--;
          end
        end
        burst.ready_cycle = cycle + pick_latency() + extra;
        rd_queue[ar.id].push_back(burst);
        state.outstanding++;
        if (state.outstanding > state.outstanding_peak) state.outstanding_peak = state.outstanding;
        if (state.outstanding == TbCfg.RdOutstanding) state.limit_refills++;
        if (state.outstanding > TbCfg.RdOutstanding) begin
          $error("AR: %0d read bursts outstanding, the limit is %0d", state.outstanding,
                 TbCfg.RdOutstanding);
          state.protocol_errors++;
        end
        state.read_bytes[ar.id] += bytes;
        state.read_bursts[ar.id]++;
        if (state.log_reads) state.ar_log.push_back('{cycle, ar.id, ar.addr, bytes});
      end

      // Read data: hold an offered beat, else pick a ready head, switching IDs only
      // between bursts unless interleaving is on
      if (r_valid_q && axi_req_i.r_ready) begin
        if (r_resp_q != AxiRespOkay) begin
          state.error_log.push_back('{bench.cycle, 1'b0, r_id_q, rd_queue[r_id_q][0].addr, r_resp_q,
                                      state.outstanding});
        end
        rd_queue[r_id_q][0].beat++;
        if (rd_queue[r_id_q][0].beat == rd_queue[r_id_q][0].beats) begin
          void'(rd_queue[r_id_q].pop_front());
          state.outstanding--;
          current_id = -1;
        end
        r_valid_q <= 1'b0;
      end
      if (state.outstanding == TbCfg.RdOutstanding) state.limit_cycles++;
      if (!(r_valid_q && !axi_req_i.r_ready)) begin
        automatic int ready_ids [$];
        automatic int pick = -1;
        for (int i = 0; i < NumIds; i++) begin
          if (rd_queue[i].size() > 0 && rd_queue[i][0].ready_cycle <= cycle) ready_ids.push_back(i);
        end
        if (current_id >= 0 && !state.interleave) begin
          pick = current_id;
        end else if (ready_ids.size() > 0) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        end
        if (pick >= 0) begin
          automatic rd_burst_t   burst = rd_queue[pick][0];
          automatic int unsigned addr = (burst.addr / Bytes) * Bytes + burst.beat * Bytes;
          automatic bit last = burst.beat + 1 == burst.beats;
          automatic logic [1:0] resp = (state.error_last_beat && !last) ? AxiRespOkay : burst.resp;
          current_id = pick;
          r_valid_q <= 1'b1;
          r_id_q <= AxiIdBits'(pick);
          r_data_q <= (resp == AxiRespOkay) ? read_beat(addr) : {(DataBits / 32) {32'hDEAD_BEEF}};
          r_resp_q <= resp;
          r_last_q <= last;
        end
      end

      // Write address and data
      if (axi_req_i.aw_valid && aw_ready_q) begin
        automatic axi_ax_t aw = axi_req_i.aw;
        check_ax("AW", aw);
        if (aw.id != IdWrite) begin
          $error("AW: ID %0d, expected %0d", aw.id, IdWrite);
          state.protocol_errors++;
        end
        aw_queue.push_back('{aw.addr, aw.len + 1, aw.id});
      end
      if (axi_req_i.w_valid && w_ready_q) begin
        w_queue.push_back('{axi_req_i.w.data, axi_req_i.w.strb, axi_req_i.w.last});
      end

      // Pair W beats with their burst and store them
      while (aw_queue.size() > 0 && (w_queue.size() >= aw_queue[0].beats || w_last_queued())) begin
        automatic wr_burst_t burst = aw_queue.pop_front();
        automatic logic [1:0] resp;
        automatic int unsigned base = (burst.addr / Bytes) * Bytes;
        automatic int unsigned taken = 0;
        resp = range_error(burst.addr, burst.beats * Bytes, state.write_error_ranges);
        while (taken < burst.beats && w_queue.size() > 0) begin
          automatic wr_beat_t beat = w_queue.pop_front();
          automatic int unsigned addr = base + taken * Bytes;
          if (beat.last != (taken + 1 == burst.beats)) begin
            $error("W: WLAST %0b on beat %0d of a %0d-beat burst at 0x%08h", beat.last, taken,
                   burst.beats, burst.addr);
            state.protocol_errors++;
          end
          for (int unsigned i = 0; i < Bytes; i++) begin
            if (beat.strb[i]) begin
              if (state.check_access && state.layout != null && !state.layout.inside_region(
                      addr + i, 1, 1
                  )) begin
                $error("W: write to 0x%08h lies outside every writable buffer", addr + i);
                state.protocol_errors++;
              end else begin
                // Data of a burst answered with an error is stored all the same, so that the
                // written field can still be compared
                tb_mem_write8(addr + i, beat.data[8*i+:8]);
              end
            end
          end
          taken++;
          if (beat.last) break;
        end
        if (taken != burst.beats) begin
          $error("W: %0d beats for a %0d-beat burst at 0x%08h", taken, burst.beats, burst.addr);
          state.protocol_errors++;
        end
        b_queue.push_back('{burst.id, burst.addr, resp, cycle + state.b_latency});
      end

      // Write response
      if (b_valid_q && axi_req_i.b_ready) begin
        if (b_resp_q != AxiRespOkay) begin
          state.error_log.push_back('{bench.cycle, 1'b1, b_id_q, b_queue[0].addr, b_resp_q,
                                      state.outstanding});
        end
        void'(b_queue.pop_front());
        b_valid_q <= 1'b0;
        state.b_cycles.push_back(edge_count);
      end
      if (!(b_valid_q && !axi_req_i.b_ready) && b_queue.size() > 0 &&
          b_queue[0].ready_cycle <= cycle && b_held()) begin
        if (state.b_held_cycle == 0) state.b_held_cycle = edge_count;
      end else if (!(b_valid_q && !axi_req_i.b_ready) && b_queue.size() > 0 &&
          b_queue[0].ready_cycle <= cycle) begin
        b_valid_q <= 1'b1;
        b_id_q <= AxiIdBits'(b_queue[0].id);
        b_resp_q <= b_queue[0].resp;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      aw_ready_q <= $urandom_range(99) < state.aw_ready_pct;
      w_ready_q  <= $urandom_range(99) < state.w_ready_pct;
    end
  end

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.ar_ready = ar_ready_q;
    axi_rsp_o.aw_ready = aw_ready_q;
    axi_rsp_o.w_ready = w_ready_q;
    axi_rsp_o.r_valid = r_valid_q;
    axi_rsp_o.r.id = r_id_q;
    axi_rsp_o.r.data = r_data_q;
    axi_rsp_o.r.resp = r_resp_q;
    axi_rsp_o.r.last = r_last_q;
    axi_rsp_o.b_valid = b_valid_q;
    axi_rsp_o.b.id = b_id_q;
    axi_rsp_o.b.resp = b_resp_q;
  end

  // Ports in reset
  always @(posedge clk_i) begin
    if (!master_rst_ni) begin
      if (axi_req_i.ar_valid || axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.r_ready ||
          axi_req_i.b_ready) begin
        $error("AXI: a valid or ready is high in reset (ar %b aw %b w %b rready %b bready %b)",
               axi_req_i.ar_valid, axi_req_i.aw_valid, axi_req_i.w_valid, axi_req_i.r_ready,
               axi_req_i.b_ready);
      end
    end
  end

  // Handshake stability
  property p_stable(logic valid, logic ready, logic [$bits(
axi_ax_t
)-1:0] payload);
    @(posedge clk_i) disable iff (!master_rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_stable :
  assert property (p_stable(axi_req_i.ar_valid, axi_rsp_o.ar_ready, axi_req_i.ar))
  else $error("AR changed or dropped before ARREADY");

  a_aw_stable :
  assert property (p_stable(axi_req_i.aw_valid, axi_rsp_o.aw_ready, axi_req_i.aw))
  else $error("AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!master_rst_ni)
                   axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid &&
                   $stable(
      axi_req_i.w
  ))
  else $error("W changed or dropped before WREADY");

  a_rready :
  // RREADY comes from a register and rises at the first edge after reset
  assert property (@(posedge clk_i) master_rst_ni && $past(master_rst_ni) |-> axi_req_i.r_ready)
  else $error("RREADY is low outside reset");

endmodule
