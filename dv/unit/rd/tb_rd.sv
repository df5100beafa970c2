// Unit testbench of tme_rd with its own AXI slave, memory and scoreboard
module tb_rd #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int unsigned DataBits = Cfg.AxiDataBits;
  localparam int unsigned BusBytes = DataBits / 8;
  localparam int unsigned Words = DataBits / 64;
  localparam int unsigned Limit = Cfg.RdOutstanding;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned HalfPeriod = 5;
  localparam longint unsigned MaxCycles = 400_000;
  localparam int unsigned QpTag = 15;

  typedef struct {
    logic [15:0] tag;
    int          beat;
    bit          last;
    logic [31:0] addr;
  } exp_beat_t;

  // Half: 0 whole request, 1 first half of a split, 2 second half
  typedef struct {
    logic [31:0] addr;
    int          len;
    int          half;
    int          qp;
  } exp_ar_t;

  // qp is 1 for a QP read on ID 0, 0 otherwise, and -1 for a burst that went out during a drop,
  // whose request the scoreboard has forgotten. err_seen marks a burst that has answered an error.
  typedef struct {
    logic [31:0] addr;
    int          len;
    int          beat;
    longint      ready_at;
    int          qp;
    bit          err_seen;
  } slave_burst_t;

  // DUT ports
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b1;
  logic            [RdStreams-1:0] req_valid;
  logic            [RdStreams-1:0] req_ready;
  rd_req_t         [RdStreams-1:0] req;
  logic            [RdStreams-1:0] beat_valid;
  rd_beat_t                        beat;
  axi_ax_t                         ar;
  logic                            ar_valid;
  logic                            ar_ready;
  logic            [AxiIdBits-1:0] r_id;
  logic            [ DataBits-1:0] r_data;
  logic            [          1:0] r_resp;
  logic                            r_last;
  logic                            r_valid;
  logic                            r_ready;
  logic                            drop;
  logic                            idle;
  logic                            err_valid;
  err_report_t                     err;

  // Knobs, in percent and cycles
  int                              ar_ready_pct;
  int                              r_valid_pct;
  int                              switch_pct;
  int                              gap_pct;
  int                              lat_min;
  int                              lat_max;
  bit                              errors_on;
  bit                              r_hold;
  bit                              release_pending;
  bit                              send_in_drop;

  // Memory content and error map
  longint unsigned                 mem_key;
  longint unsigned                 err_key;

  // Requesters and scoreboard
  rd_req_t                         todo             [RdStreams] [$];
  exp_beat_t                       exp_beats        [RdStreams] [$];
  exp_ar_t                         exp_ars          [RdStreams] [$];
  int                              tag_count        [RdStreams];
  bit                              dropping;
  bit                              held_ar_valid;
  axi_ax_t                         held_ar;
  int                              second_due;

  // Slave
  slave_burst_t                    bursts           [RdStreams] [$];
  int                              in_flight;
  int                              peak_in_flight;
  int                              last_id;

  // Counters
  longint                          cycle;
  int                              since_reset;
  int                              errors;
  int                              requests;
  int                              discarded;
  int                              beats_expected;
  int                              beats_checked;
  int                              beats_flushed;
  int                              error_beats;
  int                              reports_checked;
  int                              qp_reports;
  int                              ar_qp;
  bit                              want_report;
  err_report_t                     want_err;
  int                              want_qp;
  int                              splits;
  int                              ar_count;
  bit                              measuring;
  int                              window_ars;
  int                              window_stream_ars[RdStreams];

  tme_rd #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .ar_o        (ar),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready),
      .r_id_i      (r_id),
      .r_data_i    (r_data),
      .r_resp_i    (r_resp),
      .r_last_i    (r_last),
      .r_valid_i   (r_valid),
      .r_ready_o   (r_ready),
      .err_valid_o (err_valid),
      .err_o       (err),
      .drop_i      (drop),
      .idle_o      (idle)
  );

  always #(HalfPeriod) clk = ~clk;

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [DataBits-1:0] mem_beat(logic [31:0] addr);
    logic [DataBits-1:0] data;
    for (int w = 0; w < Words; w++) begin
      data[64*w+:64] = mix(mem_key ^ 64'(addr + 32'(8 * w)));
    end
    return data;
  endfunction

  // A few whole pages answer SLVERR or DECERR, and a few 64-byte granules SLVERR
  function automatic logic [1:0] mem_resp(logic [31:0] addr);
    longint unsigned page_hash;
    longint unsigned granule_hash;
    if (!errors_on) return AxiRespOkay;
    page_hash = mix(err_key ^ 64'(addr[31:12]));
    granule_hash = mix(~err_key ^ 64'(addr[31:6]));
    if (page_hash[3:0] == 4'd0) return AxiRespSlverr;
    if (page_hash[3:0] == 4'd1) return AxiRespDecerr;
    if (granule_hash[5:0] == 6'd0) return AxiRespSlverr;
    return AxiRespOkay;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("tb_rd cycle %0d: %s", cycle, what);
  endtask

  // Expected beats and bursts of one accepted request
  function automatic void expect_request(int stream, rd_req_t request);
    int start;
    int head;
    int beats;
    int qp;
    beats = int'(request.beats);
    qp = (stream == IdSource) && request.tag[QpTag];
    for (int i = 0; i < beats; i++) begin
      exp_beats[stream].push_back('{tag: request.tag, beat: i, last: i == beats - 1,
                                  addr: request.addr + 32'(i * BusBytes)});
    end
    beats_expected += beats;
    requests++;

    start = int'(request.addr[11:0]);
    if (start + beats * BusBytes > PageBytes) begin
      head = (PageBytes - start) / BusBytes;
      exp_ars[stream].push_back('{addr: request.addr, len: head - 1, half: 1, qp: qp});
      exp_ars[stream].push_back('{addr: {request.addr[31:12] + 20'd1, 12'd0},
                                len: beats - head - 1, half: 2, qp: qp});
      splits++;
    end else begin
      exp_ars[stream].push_back('{addr: request.addr, len: beats - 1, half: 0, qp: qp});
    end
  endfunction

  function automatic void clear_expected();
    for (int s = 0; s < RdStreams; s++) begin
      beats_flushed += exp_beats[s].size();
      exp_beats[s].delete();
      exp_ars[s].delete();
    end
    second_due = -1;
  endfunction

  function automatic bit expected_empty();
    for (int s = 0; s < RdStreams; s++) begin
      if (exp_beats[s].size() != 0 || exp_ars[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit todo_empty();
    for (int s = 0; s < RdStreams; s++) begin
      if (todo[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Delivered beats
  task automatic check_beat();
    int stream;
    exp_beat_t want;
    logic [1:0] resp;
    if (beat_valid == '0) return;
    if (!$onehot(beat_valid)) begin
      fail($sformatf("several beat valids %b", beat_valid));
      return;
    end
    if (dropping) begin
      fail("beat delivered during a drop");
      return;
    end
    stream = $clog2(beat_valid);
    if (exp_beats[stream].size() == 0) begin
      fail($sformatf("stream %0d: beat with tag %h that no request expects", stream, beat.tag));
      return;
    end
    want = exp_beats[stream].pop_front();
    resp = mem_resp(want.addr);
    if (beat.tag !== want.tag || int'(beat.beat) != want.beat || beat.last !== want.last) begin
      fail($sformatf(
           "stream %0d: got tag %h beat %0d last %b, want tag %h beat %0d last %b",
           stream,
           beat.tag,
           beat.beat,
           beat.last,
           want.tag,
           want.beat,
           want.last
           ));
    end
    if (beat.err !== (resp != AxiRespOkay)) begin
      fail($sformatf(
           "stream %0d tag %h beat %0d at %h: err %b, want %b",
           stream,
           want.tag,
           want.beat,
           want.addr,
           beat.err,
           resp != AxiRespOkay
           ));
    end
    if (resp == AxiRespOkay && beat.data[DataBits-1:0] !== mem_beat(want.addr)) begin
      fail($sformatf(
           "stream %0d tag %h beat %0d at %h: wrong data", stream, want.tag, want.beat, want.addr));
    end
    if (AxiMaxDataBits'(beat.data[DataBits-1:0]) !== beat.data) begin
      fail("data bits above the bus width are not zero");
    end
    if (resp != AxiRespOkay) error_beats++;
    beats_checked++;
  endtask

  // Bursts issued on AR
  task automatic check_ar();
    int id;
    exp_ar_t want;
    id = int'(ar.id);
    ar_qp = -1;
    if (ar.burst != AxiBurstIncr || int'(ar.size) != $clog2(
            BusBytes
        ) || ar.cache != 4'b0011 || ar.prot != 3'b000) begin
      fail($sformatf(
           "AR attributes burst %b size %0d cache %b prot %b", ar.burst, ar.size, ar.cache, ar.prot
           ));
    end
    if (int'(ar.len) >= RdMaxBeats || ar.addr % BusBytes != 0) begin
      fail($sformatf("AR len %0d at %h", ar.len, ar.addr));
    end
    if (int'(ar.addr[11:0]) + (int'(ar.len) + 1) * BusBytes > PageBytes) begin
      fail($sformatf("AR at %h len %0d crosses 4 KB", ar.addr, ar.len));
    end
    if (id >= RdStreams) begin
      fail($sformatf("AR with ID %0d", id));
      return;
    end

    if (dropping) begin
      if (held_ar_valid && ar == held_ar) begin
        held_ar_valid = 1'b0;
      end else begin
        fail($sformatf("AR at %h issued during a drop", ar.addr));
      end
      return;
    end

    if (exp_ars[id].size() == 0) begin
      fail($sformatf("AR at %h on ID %0d that no request expects", ar.addr, id));
      return;
    end
    want  = exp_ars[id].pop_front();
    ar_qp = want.qp;
    if (ar.addr != want.addr || int'(ar.len) != want.len) begin
      fail($sformatf(
           "ID %0d: AR at %h len %0d, want %h len %0d", id, ar.addr, ar.len, want.addr, want.len));
    end
    if (second_due >= 0 && (want.half != 2 || id != second_due)) begin
      fail($sformatf("second half of a split on ID %0d does not follow its first", second_due));
    end
    if (second_due < 0 && want.half == 2) begin
      fail($sformatf("ID %0d: second half of a split issued apart from its first", id));
    end
    second_due = (want.half == 1) ? id : -1;
  endtask

  // Error report expected a cycle after a beat taken this cycle: the first error beat of each burst
  // gives the burst's address, and ID 0 names the QP map or the source
  function automatic void expect_report(int id, slave_burst_t head);
    want_report = r_resp != AxiRespOkay && !head.err_seen;
    want_err.resp = r_resp;
    want_err.addr = head.addr;
    want_qp = head.qp;
    case (id)
      0: want_err.stream = (head.qp > 0) ? ErrQp : ErrSource;
      1: want_err.stream = ErrStripL0;
      2: want_err.stream = ErrStripL1;
      default: want_err.stream = ErrFieldIn;
    endcase
  endfunction

  task automatic check_report();
    bit stream_ok;
    if (err_valid !== want_report) begin
      fail($sformatf(
           "burst at %h response %0d: error report %b, want %b",
           want_err.addr,
           want_err.resp,
           err_valid,
           want_report
           ));
    end else if (want_report) begin
      stream_ok = err.stream == want_err.stream;
      // An AR held through a drop has no expected request, so on ID 0 either stream will do
      if (want_qp < 0 && want_err.stream inside {ErrSource, ErrQp}) begin
        stream_ok = err.stream inside {ErrSource, ErrQp};
      end
      if (!stream_ok || err.addr !== want_err.addr || err.resp !== want_err.resp) begin
        fail($sformatf(
             "burst at %h: report stream %0d address %h response %0d, want stream %0d response %0d",
             want_err.addr,
             err.stream,
             err.addr,
             err.resp,
             want_err.stream,
             want_err.resp
             ));
      end
      reports_checked++;
      if (err.stream == ErrQp) qp_reports++;
    end
    want_report = 1'b0;
  endtask

  // Slave: AR acceptance and R beats, with latency, reordering and interleaving
  task automatic slave_step();
    int candidates[$];
    int id;
    slave_burst_t head;
    logic [31:0] addr;
    logic [1:0] resp;

    if (ar_valid && ar_ready) begin
      bursts[ar.id[1:0]].push_back('{addr: ar.addr, len: int'(ar.len), beat: 0,
                                   ready_at: cycle + longint'($urandom_range(lat_max, lat_min)),
                                   qp: ar_qp, err_seen: 1'b0});
      in_flight++;
      ar_count++;
      if (in_flight > Limit) fail($sformatf("%0d bursts in flight", in_flight));
      if (in_flight > peak_in_flight) peak_in_flight = in_flight;
    end
    ar_ready <= $urandom_range(99) < ar_ready_pct;

    check_report();
    if (r_valid && r_ready) begin
      id   = int'(r_id);
      head = bursts[id].pop_front();
      expect_report(id, head);
      if (r_resp != AxiRespOkay) head.err_seen = 1'b1;
      if (head.beat == head.len) begin
        in_flight--;
      end else begin
        head.beat++;
        bursts[id].push_front(head);
      end
    end

    if (r_valid && !r_ready) return;

    for (int s = 0; s < RdStreams; s++) begin
      if (bursts[s].size() != 0 && bursts[s][0].ready_at <= cycle && !r_hold) begin
        candidates.push_back(s);
      end
    end
    if (candidates.size() == 0 || $urandom_range(99) >= r_valid_pct) begin
      r_valid <= 1'b0;
      return;
    end

    id = candidates[$urandom_range(candidates.size()-1)];
    foreach (candidates[i]) begin
      if (candidates[i] == last_id && $urandom_range(99) >= switch_pct) id = last_id;
    end
    last_id = id;
    head = bursts[id][0];
    addr = head.addr + 32'(head.beat * BusBytes);
    resp = mem_resp(addr);
    r_valid <= 1'b1;
    r_id <= AxiIdBits'(id);
    r_last <= head.beat == head.len;
    r_resp <= resp;
    r_data <= (resp == AxiRespOkay) ? mem_beat(addr) : ~mem_beat(addr);
  endtask

  // Requesters hold a request until it is taken
  task automatic drive_requests();
    logic fire;
    for (int s = 0; s < RdStreams; s++) begin
      fire = req_valid[s] && req_ready[s];
      if (fire) begin
        if (drop || dropping) begin
          discarded++;
        end else begin
          expect_request(s, req[s]);
        end
      end
      if (!req_valid[s] || fire) begin
        if (todo[s].size() != 0 && (send_in_drop || !(drop || dropping)) && $urandom_range(
                99
            ) >= gap_pct) begin
          req_valid[s] <= 1'b1;
          req[s] <= todo[s].pop_front();
        end else begin
          req_valid[s] <= 1'b0;
        end
      end
    end
  endtask

  function automatic void clear_all();
    clear_expected();
    for (int s = 0; s < RdStreams; s++) begin
      bursts[s].delete();
    end
    in_flight = 0;
    dropping = 1'b0;
    held_ar_valid = 1'b0;
    want_report = 1'b0;
  endfunction

  // One step per clock edge, plus the edges of rst_n
  always @(posedge clk or negedge rst_n or posedge rst_n) begin
    if (!rst_n) begin
      if (clk && (ar_valid || r_ready || beat_valid != '0 || req_ready != '0)) begin
        fail($sformatf(
             "in reset: ar_valid %b r_ready %b beat_valid %b req_ready %b",
             ar_valid,
             r_ready,
             beat_valid,
             req_ready
             ));
      end
      clear_all();
      since_reset = 0;
      req_valid <= '0;
      ar_ready  <= 1'b0;
      r_valid   <= 1'b0;
    end else if (release_pending) begin
      // First cycle after reset
      release_pending = 1'b0;
      drive_requests();
    end else begin
      cycle++;
      if (cycle > MaxCycles) $fatal(1, "tb_rd: watchdog at cycle %0d", cycle);

      // RREADY and req_ready rise at the first edge after the release
      since_reset++;
      if (!r_ready && since_reset > 1) fail("RREADY low out of reset");
      if (ar_valid && ar_ready) begin
        check_ar();
        if (measuring) begin
          window_ars++;
          window_stream_ars[ar.id[1:0]]++;
        end
      end
      check_beat();

      if (idle && (in_flight != 0 || ar_valid || (!dropping && !expected_empty()))) begin
        fail($sformatf("idle with %0d bursts in flight, AR valid %b", in_flight, ar_valid));
      end

      // Drop bookkeeping mirrors the rule of the unit interface
      if (drop) begin
        if (!dropping) clear_expected();
        dropping = 1'b1;
        held_ar_valid = ar_valid && !ar_ready;
        held_ar = ar;
      end else if (dropping && idle && (req_valid & req_ready) == '0) begin
        dropping = 1'b0;
        if (held_ar_valid) fail("AR held at the drop never went out");
        held_ar_valid = 1'b0;
      end

      drive_requests();
      slave_step();
    end
  end

  // Stimulus helpers
  // Tag bit 15 marks half of the ID 0 requests as QP map reads
  function automatic logic [15:0] next_tag(int stream);
    tag_count[stream]++;
    if (stream == IdSource) return {1'($urandom), 1'b0, 14'(tag_count[stream])};
    return {2'(stream), 14'(tag_count[stream])};
  endfunction

  function automatic void add_request(int stream, logic [31:0] addr, int beats);
    rd_req_t request;
    request.addr  = addr;
    request.beats = 5'(beats);
    request.tag   = next_tag(stream);
    todo[stream].push_back(request);
  endfunction

  function automatic void add_tagged(int stream, logic [31:0] addr, int beats, bit qp);
    rd_req_t request;
    tag_count[stream]++;
    request.addr  = addr;
    request.beats = 5'(beats);
    request.tag   = {qp, 1'b0, 14'(tag_count[stream])};
    todo[stream].push_back(request);
  endfunction

  // Random request, a quarter of them placed to cross a page
  function automatic void add_random(int stream);
    int beats;
    logic [31:0] addr;
    beats = $urandom_range(RdMaxBeats, 1);
    addr  = 32'h8000_0000 | ($urandom & 32'h000f_ffff);
    addr  = addr & ~32'(BusBytes - 1);
    if (beats > 1 && $urandom_range(3) == 0) begin
      addr = {addr[31:12], 12'd0} + PageBytes - 32'($urandom_range(beats - 1, 1) * BusBytes);
    end
    add_request(stream, addr, beats);
  endfunction

  // Strip rows of a 10-bit picture, 128 bytes at 64-byte aligned bases
  function automatic void add_rows(int stream, logic [31:0] base, int stride, int strip, int rows);
    for (int y = 0; y < rows; y++) begin
      add_request(stream, base + 32'(y * stride + strip * 128), 128 / BusBytes);
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while (!(todo_empty() && req_valid == '0 && expected_empty() && idle && in_flight == 0 &&
             !dropping)) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "not drained after %0d cycles: in flight %0d, idle %b", limit, in_flight, idle));
        return;
      end
    end
  endtask

  task automatic set_knobs(int ar_pct, int r_pct, int switch_percent, int gap, int lo, int hi);
    ar_ready_pct = ar_pct;
    r_valid_pct = r_pct;
    switch_pct = switch_percent;
    gap_pct = gap;
    lat_min = lo;
    lat_max = hi;
  endtask

  task automatic start_reset(int cycles);
    @(negedge clk);
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    for (int s = 0; s < RdStreams; s++) todo[s].delete();
    repeat (cycles) @(posedge clk);
  endtask

  // Release just after an edge, as a synchronous release does
  task automatic end_reset();
    @(posedge clk);
    #1;
    release_pending = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic pulse_drop(int cycles);
    @(posedge clk);
    drop <= 1'b1;
    repeat (cycles) @(posedge clk);
    drop <= 1'b0;
  endtask

  // Drop while the first half of a split waits on AR or is being taken, so that its second
  // half is never issued
  task automatic drop_on_first_half(bit taken);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(ar_valid && ar_ready == taken && exp_ars[ar.id[1:0]].size() != 0 &&
                 exp_ars[ar.id[1:0]][0].half == 1) && waited < 5000);
    if (waited >= 5000) begin
      fail("no split waited on AR");
      return;
    end
    drop = 1'b1;
    @(negedge clk);
    drop = 1'b0;
  endtask

  // Scenarios
  task automatic run_mixed();
    errors_on = 1'b1;
    set_knobs(70, 80, 50, 30, 1, 40);
    for (int i = 0; i < 250; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
    wait_drained(200_000);
    set_knobs(30, 50, 90, 60, 20, 120);
    for (int i = 0; i < 150; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
    wait_drained(200_000);
    set_knobs(100, 100, 10, 0, 0, 3);
    for (int i = 0; i < 150; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
    wait_drained(200_000);
  endtask

  task automatic run_split();
    errors_on = 1'b1;
    set_knobs(60, 85, 50, 10, 1, 30);
    // The base and stride of the design review's example, then page ends directly
    add_rows(IdStripL0, 32'h8000_0040, 7680, 31, 120);
    add_rows(IdStripL1, 32'h8000_0040, 7680, 30, 120);
    add_rows(IdSource, 32'h8000_0fc0, 4096, 0, 80);
    add_rows(IdField, 32'h8010_0f80, 4160, 0, 80);
    wait_drained(100_000);
    set_knobs(100, 100, 50, 0, 0, 2);
    for (int s = 0; s < RdStreams; s++) add_rows(s, 32'h8020_0fc0 + 32'(s << 20), 4096, 0, 60);
    wait_drained(100_000);
    if (splits < 300) fail($sformatf("only %0d requests crossed a page", splits));
  endtask

  task automatic run_stream();
    errors_on = 1'b0;
    set_knobs(100, 100, 50, 0, 2, 2);

    // Four streams of single beats share the AR channel evenly
    for (int i = 0; i < 400; i++)
      for (int s = 0; s < RdStreams; s++) begin
        add_request(s, 32'h8000_0000 + 32'(i * 64 + s * 65536), 1);
      end
    wait_cycles(50);
    measuring  = 1'b1;
    window_ars = 0;
    for (int s = 0; s < RdStreams; s++) window_stream_ars[s] = 0;
    wait_cycles(1000);
    measuring = 1'b0;
    if (window_ars != 1000)
      fail($sformatf("%0d bursts in 1000 cycles from four streams", window_ars));
    for (int s = 0; s < RdStreams; s++) begin
      if (window_stream_ars[s] < 249 || window_stream_ars[s] > 251) begin
        fail($sformatf("stream %0d got %0d of 1000 bursts", s, window_stream_ars[s]));
      end
    end
    wait_drained(20_000);

    // One stream alone still issues every cycle
    for (int i = 0; i < 600; i++) add_request(IdStripL1, 32'h8000_0000 + 32'(i * 64), 1);
    wait_cycles(50);
    measuring  = 1'b1;
    window_ars = 0;
    wait_cycles(500);
    measuring = 1'b0;
    if (window_ars != 500) fail($sformatf("%0d bursts in 500 cycles from one stream", window_ars));
    wait_drained(20_000);

    // Long bursts back to back
    set_knobs(100, 100, 0, 0, 0, 0);
    for (int i = 0; i < 100; i++)
      for (int s = 0; s < RdStreams; s++) begin
        add_request(s, 32'h8000_0000 + 32'(i * 512 + s * 65536), RdMaxBeats);
      end
    wait_drained(40_000);
  endtask

  task automatic run_limit();
    errors_on = 1'b0;
    for (int round = 0; round < 3; round++) begin
      set_knobs(100, 100, 50, 0, 0, 5);
      r_hold = 1'b1;
      for (int i = 0; i < 30; i++)
      for (int s = 0; s < RdStreams; s++) begin
        case (round)
          0: add_request(s, 32'h8000_0000 + 32'(i * 4096 + s * 512), $urandom_range(4, 1));
          1: add_request(s, 32'h8000_0fc0 + 32'(i * 4096), 128 / BusBytes);
          default: add_random(s);
        endcase
      end
      wait_cycles(300);
      if (round < 2 && in_flight != Limit) begin
        fail($sformatf("round %0d: %0d bursts in flight, want %0d", round, in_flight, Limit));
      end
      if (round == 2 && in_flight < Limit - 1) begin
        fail($sformatf(
             "round %0d: %0d bursts in flight, want at least %0d", round, in_flight, Limit - 1));
      end
      r_hold = 1'b0;
      wait_drained(50_000);
    end
  endtask

  task automatic run_drop();
    errors_on = 1'b1;
    set_knobs(70, 80, 50, 20, 1, 60);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 60; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
      wait_cycles($urandom_range(600, 100));
      pulse_drop((round % 3 == 2) ? $urandom_range(6, 2) : 1);
      wait_cycles($urandom_range(40, 0));
    end
    wait_drained(100_000);

    set_knobs(30, 80, 50, 0, 1, 20);
    for (int round = 0; round < 6; round++) begin
      for (int s = 0; s < RdStreams; s++) add_rows(s, 32'h8030_0fc0 + 32'(s << 20), 4096, 0, 20);
      wait_cycles($urandom_range(30, 5));
      drop_on_first_half(round[0]);
      wait_drained(20_000);
    end

    // Requests that keep coming during a drop are thrown away
    set_knobs(70, 80, 50, 50, 1, 60);
    send_in_drop = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 150; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
      wait_cycles($urandom_range(200, 20));
      pulse_drop(1);
      wait_drained(20_000);
    end
    send_in_drop = 1'b0;

    set_knobs(70, 80, 50, 20, 1, 60);
    for (int i = 0; i < 50; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
    wait_drained(100_000);
  endtask

  // The reads of a tile job as the interface specification lists them per CTU, for the tile of
  // CTU columns first to last of a picture of width x height samples, CTU rows top to bottom
  // only. Rows and strips of the picture's right half lie above 8 KB in their row.
  task automatic add_tile_reads(int width, int height, int first, int last, int top, int bottom);
    int bps;
    int range_cols;
    int range_y;
    int lanes;
    int row_bytes;
    int block_cols;
    int block_rows;
    int ctu_cols;
    logic [31:0] src_base;
    logic [31:0] ref_base;
    logic [31:0] qp_base;
    logic [31:0] field_base;
    int stride;
    int qp_stride;
    int field_stride;
    bps = Large ? 2 : 1;
    range_cols = Cfg.RangeX / 64;
    range_y = Cfg.RangeY;
    lanes = Cfg.Lanes;
    ctu_cols = (width + 63) / 64;
    block_cols = (width + 15) / 16;
    block_rows = (height + 15) / 16;
    stride = 64 * ((width * bps + 63) / 64);
    qp_stride = 128;
    field_stride = 64 * ((16 * block_cols + 63) / 64);
    src_base = 32'h8000_0040;
    ref_base = 32'h9000_0040;
    qp_base = 32'hA000_0000;
    field_base = 32'hB000_0000;
    for (int cy = top; cy <= bottom; cy++) begin
      for (int cx = first; cx <= last; cx++) begin
        int strip_low;
        int strip_high;
        int cols;

        // Source rows and the QP beat
        cols = (64 * cx + 63 < width) ? 64 : width - 64 * cx;
        row_bytes = BusBytes * ((cols * bps + BusBytes - 1) / BusBytes);
        for (int y = 64 * cy; y < 64 * cy + 64 && y < height; y++) begin
          add_tagged(IdSource, src_base + 32'(y * stride + 64 * cx * bps), row_bytes / BusBytes,
                     1'b0);
        end
        add_tagged(IdSource, (qp_base + 32'(cy * qp_stride + cx)) & ~32'(BusBytes - 1), 1, 1'b1);

        // Field-in entries of the CTU's blocks
        cols = (4 * cx + 3 < block_cols) ? 4 : block_cols - 4 * cx;
        for (int by = 4 * cy + 1; by <= 4 * cy + 3 && by < block_rows; by++) begin
          add_tagged(IdField, field_base + 32'(by * field_stride + 64 * cx),
                     (16 * cols + BusBytes - 1) / BusBytes, 1'b0);
        end

        // Strips, with the extra strips of the tile row's first and last CTU
        strip_low  = (cx == first) ? cx - range_cols - 1 : cx + range_cols;
        strip_high = (cx == last) ? cx + range_cols + 1 : cx + range_cols;
        for (int strip = strip_low; strip <= strip_high; strip++) begin
          if (strip < 0 || strip >= ctu_cols) continue;
          cols = (64 * strip + 63 < width) ? 64 : width - 64 * strip;
          row_bytes = BusBytes * ((cols * bps + BusBytes - 1) / BusBytes);
          for (int lane = 0; lane < lanes; lane++) begin
            for (int y = 64 * cy - range_y - 3; y <= 64 * cy + 63 + range_y + 4; y++) begin
              if (y < 0 || y >= height) continue;
              add_tagged(lane == 0 ? IdStripL0 : IdStripL1,
                         ref_base + 32'(lane << 24) + 32'(y * stride + 64 * strip * bps),
                         row_bytes / BusBytes, 1'b0);
            end
          end
        end
      end
    end
  endtask

  task automatic run_tile();
    errors_on = 1'b0;

    // Left, middle and right tiles of a 7680-wide picture and the last columns of 8192
    set_knobs(80, 90, 50, 10, 1, 40);
    add_tile_reads(7680, 256, 0, 1, 0, 1);
    wait_drained(200_000);
    add_tile_reads(7680, 256, 58, 61, 1, 1);
    wait_drained(200_000);
    add_tile_reads(8192, 136, 125, 127, 1, 2);
    wait_drained(200_000);

    // A one-column tile of a picture of 68 CTU rows, and the right edge of 8168 at full speed
    set_knobs(100, 100, 50, 0, 0, 4);
    add_tile_reads(4200, 4352, 65, 65, 66, 67);
    wait_drained(200_000);
    add_tile_reads(8168, 200, 126, 127, 0, 0);
    wait_drained(200_000);
    // Only the 128-byte rows of 10-bit samples can cross a page
    if (Large && splits == 0) fail("no request of the tiles crossed a page");
  endtask

  task automatic run_reset();
    errors_on = 1'b1;
    set_knobs(70, 80, 50, 20, 1, 60);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 60; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
      wait_cycles($urandom_range(600, 50));
      start_reset($urandom_range(4, 1));
      for (int s = 0; s < RdStreams; s++) add_random(s);
      for (int i = 0; i < 20; i++) for (int s = 0; s < RdStreams; s++) add_random(s);
      end_reset();
    end
    wait_drained(100_000);
  endtask

  initial begin
    string scenario;
    longint unsigned key;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mixed";
    key = {$urandom, $urandom};
    mem_key = mix(key);
    err_key = mix(~key);

    req_valid = '0;
    req = '0;
    drop = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r_id = '0;
    r_data = '0;
    r_resp = '0;
    r_last = 1'b0;
    r_hold = 1'b0;
    release_pending = 1'b0;
    send_in_drop = 1'b0;
    measuring = 1'b0;
    second_due = -1;
    last_id = 0;
    set_knobs(100, 100, 50, 0, 1, 4);
    for (int s = 0; s < RdStreams; s++) tag_count[s] = 0;

    // Power-on reset with a falling edge, so that random start states are cleared
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    end_reset();

    case (scenario)
      "mixed":  run_mixed();
      "split":  run_split();
      "stream": run_stream();
      "limit":  run_limit();
      "drop":   run_drop();
      "reset":  run_reset();
      "tile":   run_tile();
      default:  fail({"unknown scenario ", scenario});
    endcase

    wait_drained(100_000);
    if (beats_checked + beats_flushed != beats_expected) begin
      fail($sformatf(
           "%0d beats expected, %0d delivered and %0d dropped",
           beats_expected,
           beats_checked,
           beats_flushed
           ));
    end
    if (requests == 0 || beats_checked == 0) fail("no traffic");
    if (errors_on && (reports_checked == 0 || qp_reports == 0)) begin
      fail($sformatf("%0d error reports, %0d of the QP map", reports_checked, qp_reports));
    end
    $display("tb_rd %s %s: %0d requests (%0d split, %0d discarded), %0d bursts, peak %0d in flight",
             Large ? "large" : "small", scenario, requests, splits, discarded, ar_count,
             peak_in_flight);
    $display("tb_rd %s %s: %0d beats checked (%0d with errors), %0d dropped, %0d cycles",
             Large ? "large" : "small", scenario, beats_checked, error_beats, beats_flushed, cycle);
    $display("tb_rd %s %s: %0d error reports checked, %0d of the QP map",
             Large ? "large" : "small", scenario, reports_checked, qp_reports);
    if (errors != 0) $fatal(1, "tb_rd: FAIL with %0d errors", errors);
    $display("tb_rd: PASS");
    $finish;
  end

endmodule
