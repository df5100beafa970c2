// AXI4 read engine of the fetch stage. Requests of the four streams wait in
// small FIFOs, and a round-robin arbiter moves one per cycle into the AR
// register while credits remain. A request that crosses a 4 KB boundary leaves
// as two bursts back to back. Every burst on the bus is kept in an in-order
// FIFO per ID, whose head tags the returning beats, so the IDs can interleave
// freely on R. The addresses of the outstanding bursts sit in a RAM in the
// same order per ID, read at the head of the returning beat's ID, so the first
// error beat of a burst can be reported with the burst's address.
module tme_rd
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic        [      RdStreams-1:0] req_valid_i,
    output logic        [      RdStreams-1:0] req_ready_o,
    input  rd_req_t     [      RdStreams-1:0] req_i,
    output logic        [      RdStreams-1:0] beat_valid_o,
    output rd_beat_t                          beat_o,
    output axi_ax_t                           ar_o,
    output logic                              ar_valid_o,
    input  logic                              ar_ready_i,
    input  logic        [      AxiIdBits-1:0] r_id_i,
    input  logic        [Cfg.AxiDataBits-1:0] r_data_i,
    input  logic        [                1:0] r_resp_i,
    input  logic                              r_last_i,
    input  logic                              r_valid_i,
    output logic                              r_ready_o,
    output logic                              err_valid_o,
    output err_report_t                       err_o,
    input  logic                              drop_i,
    output logic                              idle_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataBits / 8;
  localparam int unsigned SizeLog = $clog2(BusBytes);
  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBeatBits = PageBits - SizeLog;
  localparam int unsigned PageBeats = 1 << PageBeatBits;
  localparam int unsigned BeatBits = $clog2(RdMaxBeats);
  localparam int unsigned StreamBits = $clog2(RdStreams);
  localparam int unsigned Limit = Cfg.RdOutstanding;
  localparam int unsigned CreditBits = $clog2(Limit + 1);
  localparam int unsigned FrontDepth = 2;
  localparam int unsigned FrontCountBits = $clog2(FrontDepth + 1);
  localparam int unsigned TrackCountBits = $clog2(Limit + 1);
  localparam logic [3:0] ArCache = 4'b0011;
  localparam int unsigned SlotBits = $clog2(Limit);
  localparam int unsigned AddrSlotBits = StreamBits + SlotBits;

  // Request with its page split worked out on entry
  typedef struct packed {
    rd_req_t             req;
    logic                split;
    logic [BeatBits-1:0] head_beats;
  } front_t;

  // What the beats of one burst need
  typedef struct packed {
    logic [15:0]         tag;
    logic [BeatBits-1:0] first_beat;
    logic [BeatBits-1:0] last_count;
    logic                closes;
  } burst_t;

  logic live_q;
  logic dropping_q;
  logic stop;

  logic [RdStreams-1:0] front_valid;
  logic [RdStreams-1:0] front_ready;
  logic [RdStreams-1:0] front_pop;
  front_t [RdStreams-1:0] front_in;
  front_t [RdStreams-1:0] front;
  logic [RdStreams-1:0][FrontCountBits-1:0] front_count;

  logic [StreamBits-1:0] rr_q;
  logic [StreamBits-1:0] pick;
  logic [StreamBits-1:0] candidate;
  logic pick_valid;
  front_t picked;
  logic [BeatBits-1:0] tail_last;
  logic room_one;
  logic room_two;
  logic ar_load;
  logic grant_early;
  logic grant;
  logic issue_tail;
  logic drop_tail;

  axi_ax_t ar_q;
  logic ar_valid_q;
  burst_t ar_burst_q;
  axi_ax_t tail_ar_q;
  logic tail_valid_q;
  burst_t tail_burst_q;
  logic [CreditBits-1:0] reserved_q;
  logic [CreditBits-1:0] credits_kept;
  logic [CreditBits-1:0] credits_taken;
  logic [CreditBits-1:0] credits_kept_less;
  logic [CreditBits-1:0] credits_taken_less;
  logic [1:0] credit_pick;

  logic [RdStreams-1:0] track_push;
  logic [RdStreams-1:0] track_pop;
  logic [RdStreams-1:0] track_valid;
  logic [RdStreams-1:0] track_ready;
  burst_t [RdStreams-1:0] track_head;
  logic [RdStreams-1:0][TrackCountBits-1:0] track_count;
  logic [RdStreams-1:0][BeatBits-1:0] beat_count_q;

  logic r_fire;
  logic [StreamBits-1:0] r_stream;
  burst_t r_burst;
  logic [BeatBits-1:0] r_count;
  logic burst_done;
  logic done_q;
  logic [AxiMaxDataBits-1:0] r_data_wide;

  logic [RdStreams-1:0] beat_valid_q;
  rd_beat_t beat_q;

  logic r_err;
  logic [RdStreams-1:0] err_seen_q;
  logic err_valid_q;
  err_stream_e err_stream_q;
  logic [1:0] err_resp_q;
  logic [RdStreams-1:0][SlotBits-1:0] addr_tail_q;
  logic [RdStreams-1:0][SlotBits-1:0] addr_head_q;
  logic addr_write;
  logic [AddrSlotBits-1:0] addr_write_slot;
  logic [AddrSlotBits-1:0] addr_read_slot;
  logic [AxiAddrBits-1:SizeLog] err_addr;

  // Out of reset one edge after rst_ni rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A drop lasts until everything issued before it has come back. Requests
  // taken meanwhile are thrown away, so the drop ends only in an idle cycle
  // that accepts none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= 1'b0;
    end else if (drop_i) begin
      dropping_q <= 1'b1;
    end else if (idle_o && !(|(req_valid_i & req_ready_o))) begin
      dropping_q <= 1'b0;
    end
  end

  assign stop = drop_i || dropping_q;

  // Request FIFOs
  for (genvar s = 0; s < RdStreams; s++) begin : gen_front
    logic [PageBeatBits:0] to_page_end;

    assign to_page_end = (PageBeatBits + 1)'(PageBeats) -
        (PageBeatBits + 1)'(req_i[s].addr[PageBits-1:SizeLog]);
    assign front_in[s].req = req_i[s];
    assign front_in[s].split = (PageBeatBits + 1)'(req_i[s].beats) > to_page_end;
    assign front_in[s].head_beats = to_page_end[BeatBits-1:0];

    assign req_ready_o[s] = front_ready[s] && live_q;
    assign front_pop[s] = stop || (grant && pick == StreamBits'(s));

    tme_fifo #(
        .T    (front_t),
        .Depth(FrontDepth)
    ) u_front (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (stop),
        .in_valid_i (req_valid_i[s] && live_q),
        .in_ready_o (front_ready[s]),
        .in_data_i  (front_in[s]),
        .out_valid_o(front_valid[s]),
        .out_ready_i(front_pop[s]),
        .out_data_o (front[s]),
        .count_o    (front_count[s])
    );
  end

  // Round robin from the stream after the last grant
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    candidate = '0;
    for (int k = RdStreams; k >= 1; k--) begin
      candidate = rr_q + StreamBits'(k);
      if (front_valid[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  assign picked = front[pick];
  assign tail_last = BeatBits'(picked.req.beats - 5'(picked.head_beats) - 5'd1);

  // Credits are taken at grant, both halves of a split at once. The winner
  // waits for room instead of passing its turn, so a split request is never
  // starved by single bursts.
  assign room_one = reserved_q < CreditBits'(Limit);
  assign room_two = reserved_q < CreditBits'(Limit - 1);
  assign ar_load = !ar_valid_q || ar_ready_i;
  assign issue_tail = tail_valid_q && ar_load && !stop;
  assign drop_tail = tail_valid_q && stop;
  assign grant_early = pick_valid && !tail_valid_q && !stop && (picked.split ? room_two : room_one);
  assign grant = grant_early && ar_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (grant) begin
      rr_q <= pick;
    end
  end

  // AR register and the pending second half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      ar_q         <= '0;
      ar_burst_q   <= '0;
      tail_valid_q <= 1'b0;
      tail_ar_q    <= '0;
      tail_burst_q <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= issue_tail || grant;
      end

      if (issue_tail) begin
        ar_q         <= tail_ar_q;
        ar_burst_q   <= tail_burst_q;
        tail_valid_q <= 1'b0;
      end else if (drop_tail) begin
        tail_valid_q <= 1'b0;
      end else if (grant) begin
        ar_q.id <= AxiIdBits'(pick);
        ar_q.addr <= picked.req.addr;
        ar_q.size <= 3'(SizeLog);
        ar_q.burst <= AxiBurstIncr;
        ar_q.cache <= ArCache;
        ar_q.prot <= 3'b000;
        ar_burst_q.tag <= picked.req.tag;
        ar_burst_q.first_beat <= '0;

        if (picked.split) begin
          ar_q.len <= 8'(picked.head_beats - 1'b1);
          ar_burst_q.last_count <= picked.head_beats - 1'b1;
          ar_burst_q.closes <= 1'b0;

          tail_valid_q <= 1'b1;
          tail_ar_q.id <= AxiIdBits'(pick);
          tail_ar_q.addr <= {picked.req.addr[AxiAddrBits-1:PageBits] + 1'b1, PageBits'(0)};
          tail_ar_q.len <= 8'(tail_last);
          tail_ar_q.size <= 3'(SizeLog);
          tail_ar_q.burst <= AxiBurstIncr;
          tail_ar_q.cache <= ArCache;
          tail_ar_q.prot <= 3'b000;
          tail_burst_q.tag <= picked.req.tag;
          tail_burst_q.first_beat <= picked.head_beats;
          tail_burst_q.last_count <= tail_last;
          tail_burst_q.closes <= 1'b1;
        end else begin
          ar_q.len <= 8'(picked.req.beats - 1'b1);
          ar_burst_q.last_count <= BeatBits'(picked.req.beats - 1'b1);
          ar_burst_q.closes <= 1'b1;
        end
      end
    end
  end

  assign ar_o = ar_q;
  assign ar_valid_o = ar_valid_q;

  // Credits. ARREADY comes late in the cycle, so all four sums are formed
  // ahead and it only picks one. A burst returns its credit a cycle after its
  // last beat, which keeps the R channel out of the count's path, and for that
  // cycle the count is one above the bursts tracked.
  assign burst_done = r_fire && r_last_i;
  assign credits_kept = reserved_q - (drop_tail ? CreditBits'(1) : '0);
  assign credits_taken = credits_kept +
      (grant_early ? (picked.split ? CreditBits'(2) : CreditBits'(1)) : '0);
  assign credits_kept_less = credits_kept - 1'b1;
  assign credits_taken_less = credits_taken - 1'b1;
  assign credit_pick = {ar_load, done_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      reserved_q <= '0;
    end else begin
      done_q <= burst_done;
      case (credit_pick)
        2'b00:   reserved_q <= credits_kept;
        2'b01:   reserved_q <= credits_kept_less;
        2'b10:   reserved_q <= credits_taken;
        default: reserved_q <= credits_taken_less;
      endcase
    end
  end

  // Outstanding bursts, one in-order FIFO per ID
  for (genvar s = 0; s < RdStreams; s++) begin : gen_track
    assign track_push[s] = ar_valid_q && ar_ready_i && ar_q.id == AxiIdBits'(s);
    assign track_pop[s]  = burst_done && r_stream == StreamBits'(s);

    tme_fifo #(
        .T    (burst_t),
        .Depth(Limit)
    ) u_track (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (track_push[s]),
        .in_ready_o (track_ready[s]),
        .in_data_i  (ar_burst_q),
        .out_valid_o(track_valid[s]),
        .out_ready_i(track_pop[s]),
        .out_data_o (track_head[s]),
        .count_o    (track_count[s])
    );
  end

  // Returned beats
  assign r_ready_o = live_q;
  assign r_fire = r_valid_i && r_ready_o;
  assign r_stream = r_id_i[StreamBits-1:0];
  assign r_burst = track_head[r_stream];
  assign r_count = beat_count_q[r_stream];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (r_fire) begin
      beat_count_q[r_stream] <= r_last_i ? '0 : r_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= '0;
      if (r_fire && !stop) begin
        beat_valid_q[r_stream] <= 1'b1;
      end
    end
  end

  if (Cfg.AxiDataBits < AxiMaxDataBits) begin : gen_pad
    assign r_data_wide = {{(AxiMaxDataBits - Cfg.AxiDataBits) {1'b0}}, r_data_i};
  end else begin : gen_full
    assign r_data_wide = r_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      beat_q.tag  <= r_burst.tag;
      beat_q.beat <= 5'(r_burst.first_beat + r_count);
      beat_q.last <= r_last_i && r_burst.closes;
      beat_q.err  <= r_err;
      beat_q.data <= r_data_wide;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

  // Error reports, one for the first error beat of each burst, dropped data included, a cycle
  // after the beat like the beat itself
  assign r_err = r_resp_i inside {AxiRespSlverr, AxiRespDecerr};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q  <= '0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= r_fire && r_err && !err_seen_q[r_stream];
      if (r_fire) begin
        err_seen_q[r_stream] <= !r_last_i && (err_seen_q[r_stream] || r_err);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      case (r_stream)
        StreamBits'(IdSource): err_stream_q <= r_burst.tag[QpTagBit] ? ErrQp : ErrSource;
        StreamBits'(IdStripL0): err_stream_q <= ErrStripL0;
        StreamBits'(IdStripL1): err_stream_q <= ErrStripL1;
        default: err_stream_q <= ErrFieldIn;
      endcase
      err_resp_q <= r_resp_i;
    end
  end

  // Burst addresses, written as AR is taken and read with each beat. A slot is written only while
  // its ID has room and read only while the ID has a burst outstanding, so the two never meet.
  assign addr_write = ar_valid_q && ar_ready_i;
  assign addr_write_slot = {ar_q.id[StreamBits-1:0], addr_tail_q[ar_q.id[StreamBits-1:0]]};
  assign addr_read_slot = {r_stream, addr_head_q[r_stream]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_tail_q <= '0;
      addr_head_q <= '0;
    end else begin
      for (int s = 0; s < RdStreams; s++) begin
        if (track_push[s]) addr_tail_q[s] <= addr_tail_q[s] + 1'b1;
        if (track_pop[s]) addr_head_q[s] <= addr_head_q[s] + 1'b1;
      end
    end
  end

  tme_ram_1r1w #(
      .Depth(RdStreams * Limit),
      .Width(AxiAddrBits - SizeLog)
  ) u_burst_addr (
      .clk_i    (clk_i),
      .wr_en_i  (addr_write),
      .wr_addr_i(addr_write_slot),
      .wr_data_i(ar_q.addr[AxiAddrBits-1:SizeLog]),
      .rd_en_i  (r_fire),
      .rd_addr_i(addr_read_slot),
      .rd_data_o(err_addr)
  );

  always_comb begin
    err_o = '0;
    err_o.stream = err_stream_q;
    err_o.resp = err_resp_q;
    err_o.addr = {err_addr, SizeLog'(0)};
  end

  assign err_valid_o = err_valid_q;

  // The credit of a burst that has just finished no longer counts as outstanding
  assign idle_o = reserved_q == CreditBits'(done_q) && !(|front_valid) && !(|beat_valid_q);

  // The address slots of an ID wrap with their pointers
  if (Limit != (1 << SlotBits)) begin : g_limit_check
    $error("tme_rd: RdOutstanding must be a power of two");
  end

`ifndef SYNTHESIS
  // Assertions
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [TrackCountBits+StreamBits-1:0] tracked;

  always_comb begin
    tracked = '0;
    for (int s = 0; s < RdStreams; s++) begin
      tracked += (TrackCountBits + StreamBits)'(track_count[s]);
    end
  end

  for (genvar s = 0; s < RdStreams; s++) begin : gen_assert
    assert property (front_count[s] <= FrontCountBits'(FrontDepth));
    assert property (track_push[s] |-> track_ready[s]);
    assert property (SlotBits'(addr_tail_q[s] - addr_head_q[s]) == SlotBits'(track_count[s]));
    assert property (req_valid_i[s] |-> req_i[s].beats inside {[1 : RdMaxBeats]});
    assert property (req_valid_i[s] |-> req_i[s].addr[SizeLog-1:0] == '0);
    assert property (disable iff (!rst_ni || drop_i)
                     req_valid_i[s] && !req_ready_o[s] && !drop_i |=> req_valid_i[s] && $stable(
        req_i[s]
    ));
  end

  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o));
  assert property (ar_valid_o |->
                   32'(ar_o.addr[PageBits-1:0]) + (32'(ar_o.len) + 1) * BusBytes <= 1 << PageBits);
  assert property (ar_valid_o |-> 32'(ar_o.len) < RdMaxBeats && ar_o.addr[SizeLog-1:0] == '0);
  assert property (reserved_q <= CreditBits'(Limit));
  assert property (tracked <= (TrackCountBits + StreamBits)'(reserved_q));
  assert property ((TrackCountBits + StreamBits)'(reserved_q) ==
                   tracked + (TrackCountBits + StreamBits)'(ar_valid_q) +
                   (TrackCountBits + StreamBits)'(tail_valid_q) +
                   (TrackCountBits + StreamBits)'(done_q));
  assert property (r_valid_i |-> 32'(r_id_i) < RdStreams && track_valid[r_stream]);
  assert property (r_fire |-> r_last_i == (r_count == r_burst.last_count));
  assert property ($onehot0(beat_valid_o));
  assert property (tail_valid_q |-> ar_valid_q);
`endif

endmodule
