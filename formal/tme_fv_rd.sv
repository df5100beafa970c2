// Properties of tme_rd, for the prover and the simulator
//
// The AXI slave is modelled by one queue of burst lengths per ID, so beats return in order per ID
// with RLAST in place, interleaved freely across IDs. One request, picked as it is accepted, is
// followed through its bursts and beats. What lies ahead of it on its stream is counted in bursts
// and requests rather than beats, because sums of beat counts make the proof far slower.
module tme_fv_rd
  import tme_pkg::*;
#(
    parameter int unsigned Outstanding = 4,
    parameter int unsigned AddrWidth = 14,
    parameter int unsigned TagWidth = 2,
    parameter bit CheckControl = 1'b1,
    parameter bit CheckOrder = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic    [RdStreams-1:0] req_valid_i,
    input  rd_req_t [RdStreams-1:0] req_i,
    input  logic                    ar_ready_i,
    input  logic    [AxiIdBits-1:0] r_id_i,
    input  logic    [          1:0] r_resp_i,
    input  logic                    r_last_i,
    input  logic                    r_valid_i,
    input  logic                    drop_i,
    input  logic                    pick_i,
    input  logic    [          1:0] pick_stream_i,
    output logic    [RdStreams-1:0] req_ready_o,
    output axi_ax_t                 ar_o,
    output logic                    ar_valid_o,
    output logic                    r_ready_o,
    output logic    [RdStreams-1:0] beat_valid_o,
    output logic                    idle_o,
    output logic                    checked_o
);

  localparam int unsigned BusBytes = TmeCfgSmall.AxiDataBits / 8;
  localparam int unsigned SizeLog = $clog2(BusBytes);
  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBeats = 1 << (PageBits - SizeLog);
  localparam int unsigned SlotBits = $clog2(Outstanding);
  localparam int unsigned CountBits = $clog2(Outstanding + 1);
  localparam int unsigned PendingBits = 4;
  localparam logic [SlotBits-1:0] LastSlot = SlotBits'(Outstanding - 1);

  typedef logic [PendingBits-1:0] pending_t;

  rd_beat_t beat;

  // Handshakes
  logic [RdStreams-1:0] req_fire;
  logic ar_fire;
  logic [1:0] ar_stream;
  logic [4:0] ar_beats;
  logic r_fire;
  logic [1:0] r_stream;
  logic r_err;

  // Slave model
  logic [RdStreams-1:0][Outstanding-1:0][3:0] env_len_q;
  logic [RdStreams-1:0][SlotBits-1:0] env_write_q;
  logic [RdStreams-1:0][SlotBits-1:0] env_read_q;
  logic [RdStreams-1:0][CountBits-1:0] env_count_q;
  logic [RdStreams-1:0][3:0] env_beat_q;
  logic [3:0] head_len;

  // Reference state
  logic live_q;
  logic dropping_q;
  logic [CountBits:0] outstanding_q;
  logic ar_stalled_q;
  axi_ax_t ar_held_q;
  logic [RdStreams-1:0] req_stalled_q;
  rd_req_t [RdStreams-1:0] req_held_q;
  logic [RdStreams-1:0] req_split;
  pending_t [RdStreams-1:0] ar_pending_q;
  pending_t [RdStreams-1:0] r_pending_q;
  pending_t [RdStreams-1:0] out_pending_q;

  // Tracked request
  logic capture;
  logic tracked_q;
  logic [1:0] tr_stream_q;
  logic [TagWidth-1:0] tr_tag_q;
  logic [4:0] tr_beats_q;
  logic [AddrWidth-1:0] tr_addr_q;
  pending_t tr_ar_ahead_q;
  pending_t tr_r_ahead_q;
  pending_t tr_out_ahead_q;
  logic [4:0] tr_ar_done_q;
  logic [4:0] tr_r_done_q;
  logic [4:0] tr_out_done_q;
  logic [RdMaxBeats-1:0] tr_err_q;

  logic tr_ar;
  logic tr_ar_own;
  logic tr_r_own;
  logic tr_out;
  logic tr_out_own;
  logic [AxiAddrBits-1:0] expected_addr;
  logic [4:0] remaining;
  logic [PageBits-SizeLog:0] to_page_end;
  logic [PageBits-SizeLog:0] expected_beats;
  logic expected_err;
  logic ar_page_ok;
  logic ar_fields_ok;
  logic idle_ok;

  tme_fv_rd_dut #(
      .Outstanding(Outstanding),
      .AddrWidth  (AddrWidth),
      .TagWidth   (TagWidth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready_o),
      .req_i       (req_i),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat),
      .ar_o        (ar_o),
      .ar_valid_o  (ar_valid_o),
      .ar_ready_i  (ar_ready_i),
      .r_id_i      (r_id_i),
      .r_resp_i    (r_resp_i),
      .r_last_i    (r_last_i),
      .r_valid_i   (r_valid_i),
      .r_ready_o   (r_ready_o),
      .drop_i      (drop_i),
      .idle_o      (idle_o)
  );

  assign req_fire = req_valid_i & req_ready_o;
  assign ar_fire = ar_valid_o && ar_ready_i;
  assign ar_stream = ar_o.id[1:0];
  assign ar_beats = 5'(ar_o.len[3:0]) + 5'd1;
  assign r_fire = r_valid_i && r_ready_o;
  assign r_stream = r_id_i[1:0];
  assign r_err = r_resp_i inside {AxiRespSlverr, AxiRespDecerr};
  assign head_len = env_len_q[r_stream][env_read_q[r_stream]];

  // A request leaves as two bursts when it crosses a 4 KB page
  for (genvar s = 0; s < RdStreams; s++) begin : g_split
    assign req_split[s] = (PageBits - SizeLog + 1)'(req_i[s].addr[PageBits-1:SizeLog]) +
        (PageBits - SizeLog + 1)'(req_i[s].beats) > (PageBits - SizeLog + 1)'(PageBeats);
  end

  // Slave: burst lengths per ID in issue order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_len_q   <= '0;
      env_write_q <= '0;
      env_read_q  <= '0;
      env_count_q <= '0;
      env_beat_q  <= '0;
    end else begin
      if (ar_fire) begin
        env_len_q[ar_stream][env_write_q[ar_stream]] <= ar_o.len[3:0];
        env_write_q[ar_stream] <= env_write_q[ar_stream] == LastSlot ? '0 :
            env_write_q[ar_stream] + 1'b1;
      end
      if (r_fire) begin
        env_beat_q[r_stream] <= r_last_i ? '0 : env_beat_q[r_stream] + 1'b1;
      end
      if (r_fire && r_last_i) begin
        env_read_q[r_stream] <= env_read_q[r_stream] == LastSlot ? '0 : env_read_q[r_stream] + 1'b1;
      end
      for (int s = 0; s < RdStreams; s++) begin
        env_count_q[s] <= env_count_q[s] + CountBits'(ar_fire && ar_stream == 2'(s)) -
            CountBits'(r_fire && r_last_i && r_stream == 2'(s));
      end
    end
  end

  // Bus state, drop, and per stream the bursts not yet issued, the bursts not yet returned and
  // the requests not yet delivered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      dropping_q <= 1'b0;
      outstanding_q <= '0;
      ar_stalled_q <= 1'b0;
      ar_held_q <= '0;
      req_stalled_q <= '0;
      req_held_q <= '0;
      ar_pending_q <= '0;
      r_pending_q <= '0;
      out_pending_q <= '0;
    end else begin
      live_q <= 1'b1;
      dropping_q <= drop_i || dropping_q && !(idle_o && outstanding_q == '0);
      outstanding_q <= outstanding_q + (CountBits + 1)'(ar_fire) -
          (CountBits + 1)'(r_fire && r_last_i);
      ar_stalled_q <= ar_valid_o && !ar_ready_i;
      ar_held_q <= ar_o;
      req_stalled_q <= req_valid_i & ~req_ready_o & {RdStreams{!drop_i}};
      req_held_q <= req_i;
      for (int s = 0; s < RdStreams; s++) begin
        if (drop_i || dropping_q) begin
          ar_pending_q[s]  <= '0;
          r_pending_q[s]   <= '0;
          out_pending_q[s] <= '0;
        end else begin
          ar_pending_q[s] <= ar_pending_q[s] +
              (req_fire[s] ? (req_split[s] ? pending_t'(2) : pending_t'(1)) : '0) -
              pending_t'(ar_fire && ar_stream == 2'(s));
          r_pending_q[s] <= r_pending_q[s] +
              (req_fire[s] ? (req_split[s] ? pending_t'(2) : pending_t'(1)) : '0) -
              pending_t'(r_fire && r_last_i && r_stream == 2'(s));
          out_pending_q[s] <= out_pending_q[s] + pending_t'(req_fire[s]) -
              pending_t'(beat_valid_o[s] && beat.last);
        end
      end
    end
  end

  // Tracked request
  assign capture = !tracked_q && pick_i && req_fire[pick_stream_i] && !drop_i && !dropping_q;
  assign tr_ar = tracked_q && ar_fire && ar_stream == tr_stream_q;
  assign tr_ar_own = tr_ar && tr_ar_ahead_q == '0 && tr_ar_done_q != tr_beats_q;
  assign tr_r_own = tracked_q && r_fire && r_stream == tr_stream_q && tr_r_ahead_q == '0 &&
      tr_r_done_q != tr_beats_q;
  assign tr_out = tracked_q && beat_valid_o[tr_stream_q] && !dropping_q;
  assign tr_out_own = tr_out && tr_out_ahead_q == '0;
  assign checked_o = tr_out_own && beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tr_stream_q <= '0;
      tr_tag_q <= '0;
      tr_beats_q <= '0;
      tr_addr_q <= '0;
      tr_ar_ahead_q <= '0;
      tr_r_ahead_q <= '0;
      tr_out_ahead_q <= '0;
      tr_ar_done_q <= '0;
      tr_r_done_q <= '0;
      tr_out_done_q <= '0;
      tr_err_q <= '0;
    end else if (drop_i || dropping_q) begin
      tracked_q <= 1'b0;
    end else if (capture) begin
      tracked_q <= 1'b1;
      tr_stream_q <= pick_stream_i;
      tr_tag_q <= req_i[pick_stream_i].tag[TagWidth-1:0];
      tr_beats_q <= req_i[pick_stream_i].beats;
      tr_addr_q <= req_i[pick_stream_i].addr[AddrWidth-1:0];
      tr_ar_ahead_q <= ar_pending_q[pick_stream_i] - pending_t'(ar_fire && ar_stream == pick_stream_i);
      tr_r_ahead_q <= r_pending_q[pick_stream_i] -
          pending_t'(r_fire && r_last_i && r_stream == pick_stream_i);
      tr_out_ahead_q <= out_pending_q[pick_stream_i] -
          pending_t'(beat_valid_o[pick_stream_i] && beat.last);
      tr_ar_done_q <= '0;
      tr_r_done_q <= '0;
      tr_out_done_q <= '0;
      tr_err_q <= '0;
    end else if (tracked_q) begin
      if (tr_ar_own) begin
        tr_ar_done_q <= tr_ar_done_q + ar_beats;
      end else if (tr_ar && tr_ar_ahead_q != '0) begin
        tr_ar_ahead_q <= tr_ar_ahead_q - 1'b1;
      end
      if (tr_r_own) begin
        tr_err_q[tr_r_done_q[3:0]] <= r_err;
        tr_r_done_q <= tr_r_done_q + 1'b1;
      end else if (r_fire && r_last_i && r_stream == tr_stream_q && tr_r_ahead_q != '0) begin
        tr_r_ahead_q <= tr_r_ahead_q - 1'b1;
      end
      if (tr_out_own) begin
        tr_out_done_q <= tr_out_done_q + 1'b1;
        if (tr_out_done_q == tr_beats_q - 1'b1) begin
          tracked_q <= 1'b0;
        end
      end else if (tr_out && beat.last) begin
        tr_out_ahead_q <= tr_out_ahead_q - 1'b1;
      end
    end
  end

  // Expected burst of the tracked request and expected error flag of its beat
  assign expected_addr = AxiAddrBits'(tr_addr_q) + AxiAddrBits'({tr_ar_done_q, SizeLog'(0)});
  assign remaining = tr_beats_q - tr_ar_done_q;
  assign to_page_end = (PageBits - SizeLog + 1)'(PageBeats) -
      (PageBits - SizeLog + 1)'(expected_addr[PageBits-1:SizeLog]);
  assign expected_beats = to_page_end < (PageBits - SizeLog + 1)'(remaining) ? to_page_end :
      (PageBits - SizeLog + 1)'(remaining);
  assign expected_err = tr_out_done_q < tr_r_done_q ? tr_err_q[tr_out_done_q[3:0]] : r_err;

  // Legal AR fields, and what idle promises
  assign ar_page_ok = 32'(ar_o.addr[PageBits-1:0]) + (32'(ar_o.len) + 1) * BusBytes <= 1 << PageBits;
  assign ar_fields_ok = ar_o.id < AxiIdBits'(RdStreams) && ar_o.len < 8'(RdMaxBeats) &&
      ar_o.size == 3'(SizeLog) && ar_o.burst == AxiBurstIncr && ar_o.cache == 4'b0011 &&
      ar_o.prot == 3'b000 && ar_o.addr[SizeLog-1:0] == '0;
  assign idle_ok = outstanding_q == '0 && (dropping_q || ar_pending_q == '0 && out_pending_q == '0);

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Requester and slave
  always_comb begin
    for (int s = 0; s < RdStreams; s++) begin
      if (req_valid_i[s]) begin
        assume (req_i[s].beats inside {[1 : RdMaxBeats]} && req_i[s].addr[SizeLog-1:0] == '0 &&
                req_i[s].addr >> AddrWidth == '0 && req_i[s].tag >> TagWidth == '0);
      end
      if (req_stalled_q[s] && !drop_i) begin
        assume (req_valid_i[s] && req_i[s] == req_held_q[s]);
      end
    end
    if (dropping_q) assume (req_valid_i == '0);
    if (r_valid_i) begin
      assume (r_id_i < AxiIdBits'(RdStreams) && env_count_q[r_stream] != '0 &&
              r_last_i == (env_beat_q[r_stream] == head_len));
    end
  end

  // Reset, bursts, drop and idle
  always @(posedge clk_i) begin
    if (CheckControl && !rst_ni) begin
      assert (!r_ready_o && !ar_valid_o && req_ready_o == '0 && beat_valid_o == '0);
    end
    if (CheckControl && rst_ni) begin
      assert (r_ready_o == live_q);
      assert (outstanding_q <= (CountBits + 1)'(Outstanding));
      assert (!ar_valid_o || ar_page_ok && ar_fields_ok);
      assert (!ar_stalled_q || ar_valid_o && ar_o == ar_held_q);
      assert (!ar_fire || dropping_q || ar_pending_q[ar_stream] != '0);
      assert ((beat_valid_o & (beat_valid_o - 1'b1)) == '0);
      for (int s = 0; s < RdStreams; s++) begin
        assert (!beat_valid_o[s] || dropping_q || out_pending_q[s] != '0);
      end
      assert (!dropping_q || beat_valid_o == '0);
      assert (!dropping_q || !ar_valid_o || ar_stalled_q);
      assert (!idle_o || idle_ok);
    end
  end

  // Bursts and beats of the tracked request
  always @(posedge clk_i) begin
    if (CheckOrder && rst_ni) begin
      assert (!tr_ar_own || ar_o.addr == expected_addr &&
              (PageBits - SizeLog + 1)'(ar_beats) == expected_beats);
      assert (!tr_out_own || beat.tag == 16'(tr_tag_q) && beat.beat == tr_out_done_q &&
              beat.last == (tr_out_done_q == tr_beats_q - 1'b1) && beat.err == expected_err &&
              (tr_out_done_q < tr_r_done_q || tr_r_own && tr_out_done_q == tr_r_done_q));
    end
  end
`else
  // Requester and slave
  for (genvar s = 0; s < RdStreams; s++) begin : g_stream
    m_req_shape :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[s] |-> req_i[s].beats inside {[1 : RdMaxBeats]} &&
        req_i[s].addr[SizeLog-1:0] == '0 && req_i[s].addr >> AddrWidth == '0 &&
        req_i[s].tag >> TagWidth == '0);

    m_req_held :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        req_stalled_q[s] && !drop_i |-> req_valid_i[s] && req_i[s] == req_held_q[s]);

    a_no_stray_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_o[s] |-> dropping_q || out_pending_q[s] != '0);
  end

  m_quiet_in_drop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) dropping_q |-> req_valid_i == '0);

  m_slave :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i |-> r_id_i < AxiIdBits'(RdStreams) && env_count_q[r_stream] != '0 &&
      r_last_i == (env_beat_q[r_stream] == head_len));

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !r_ready_o && !ar_valid_o && req_ready_o == '0 && beat_valid_o == '0);

  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ready_o == live_q);

  // Bursts
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= (CountBits + 1)'(Outstanding));

  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> ar_page_ok && ar_fields_ok);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_stalled_q |-> ar_valid_o && ar_o == ar_held_q);

  a_ar_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire && !dropping_q |-> ar_pending_q[ar_stream] != '0);

  a_ar_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tr_ar_own |-> ar_o.addr == expected_addr &&
      (PageBits - SizeLog + 1)'(ar_beats) == expected_beats);

  // Beats
  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_valid_o & (beat_valid_o - 1'b1)) == '0);

  a_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tr_out_own |-> beat.tag == 16'(tr_tag_q) && beat.beat == tr_out_done_q &&
      beat.last == (tr_out_done_q == tr_beats_q - 1'b1) && beat.err == expected_err &&
      (tr_out_done_q < tr_r_done_q || tr_r_own && tr_out_done_q == tr_r_done_q));

  // Drop and idle
  a_drop_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropping_q |-> beat_valid_o == '0);

  a_drop_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropping_q && ar_valid_o |-> ar_stalled_q);

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> idle_ok);
`endif

endmodule
