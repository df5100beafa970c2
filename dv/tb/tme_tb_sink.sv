// AXI4-Stream record sink with programmable back-pressure
module tme_tb_sink
  import tme_pkg::*;
  import tme_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  rec_req_t rec_req_i,
    output rec_rsp_t rec_rsp_o
);

  // Back-pressure settings and the records, shared with the tests. A testbench with several
  // sinks gives each its own state before the first clock edge.
  tme_sink_state state;

  initial if (state == null) state = bench.sink;

  tme_record current;
  logic ready_q;
  logic beat_taken;
  int unsigned stall_left;

  // Counts rising edges like the testbench top, so that both give the same cycle number
  longint cycle = 1;

  function automatic int next_beat();
    return current == null ? 0 : current.beats.size();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      stall_left = 0;
      current = null;
    end else begin

      // The held beat as first offered
      if (rec_req_i.tvalid && !ready_q && state.hold_beat >= 0 && state.held_cycle == 0 &&
          next_beat() == state.hold_beat) begin
        state.held_cycle = cycle;
        state.held_tlast = rec_req_i.tlast;
      end

      // Accept a beat
      if (beat_taken) begin
        if (current == null) begin
          current = new();
          current.first_cycle = cycle;
        end
        current.beats.push_back(rec_req_i.tdata);
        state.beats_received++;
        if (rec_req_i.tlast != (current.beats.size() == TbCfg.RecordBeats)) begin
          $error("stream: TLAST %0b on beat %0d, a record has %0d beats", rec_req_i.tlast,
                 current.beats.size() - 1, TbCfg.RecordBeats);
          state.protocol_errors++;
        end
        if (rec_req_i.tlast) begin
          current.last_cycle = cycle;
          current.header = decode_header(current.beats[0]);
          state.records.put(current);
          state.records_received++;
          current = null;
        end
      end

      // Next ready. A stall may only begin after an accepted beat. Drawn on every cycle, stalls
      // kept a sink that is ready one cycle in ten idle for nine tenths of the run, and the
      // coverage simulator pays as much for an idle cycle as for a busy one.
      if (state.hold_beat >= 0 && next_beat() == state.hold_beat &&
          (state.release_cycle == 0 || cycle + 1 < state.release_cycle)) begin
        ready_q <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        ready_q <= 1'b0;
      end else if (state.stall_max > 0 && beat_taken && $urandom_range(99) < state.stall_pct) begin
        stall_left = $urandom_range(state.stall_max, 1);
        ready_q <= 1'b0;
      end else if (state.slow_from_beat > 0 && current != null &&
                   current.beats.size() >= state.slow_from_beat) begin
        ready_q <= $urandom_range(99) < state.slow_ready_pct;
      end else begin
        ready_q <= $urandom_range(99) < state.ready_pct;
      end
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  assign rec_rsp_o.tready = ready_q;
  assign beat_taken = rec_req_i.tvalid && ready_q;

  always @(posedge clk_i) begin
    if (!rst_ni && rec_req_i.tvalid) $error("stream: TVALID high in reset");
  end

  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_req_i.tvalid && !rec_rsp_o.tready |=> rec_req_i.tvalid &&
                   $stable(
      rec_req_i.tdata
  ) && $stable(
      rec_req_i.tlast
  ))
  else $error("stream: TDATA, TLAST or TVALID changed before TREADY");

endmodule
