// Simulation of the proof wrappers, so that their concurrent assertions run in the simulator
module tb_fv;
  import tme_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned FifoDepths = 4;
  localparam int unsigned Outstanding = 4;
  localparam int unsigned AddrWidth = 14;
  localparam int unsigned TagWidth = 2;
  localparam int unsigned MinChecks = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset falls before the first edge, then comes twice more in mid-traffic
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 3) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  end

  // FIFOs of depth 1 to 4
  int unsigned fifo_checks[FifoDepths];

  for (genvar d = 0; d < FifoDepths; d++) begin : g_fifo
    logic       clear;
    logic       in_valid;
    logic [1:0] in_data;
    logic       out_ready;
    logic       pick;
    logic       in_ready;
    logic       out_valid;
    logic       checked;
    logic       taken;

    tme_fv_fifo #(
        .Depth(d + 1),
        .Width(2)
    ) u_fifo (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .clear_i    (clear),
        .in_valid_i (in_valid),
        .in_data_i  (in_data),
        .out_ready_i(out_ready),
        .pick_i     (pick),
        .in_ready_o (in_ready),
        .out_valid_o(out_valid),
        .checked_o  (checked)
    );

    always @(posedge clk) begin
      taken <= !in_valid || in_ready || clear;
      if (rst_n && checked) fifo_checks[d]++;
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        clear <= 1'b0;
        in_valid <= 1'b0;
        in_data <= '0;
        out_ready <= 1'b0;
        pick <= 1'b0;
      end else begin
        clear <= $urandom_range(99) == 0;
        if (taken) begin
          in_valid <= $urandom_range(3) != 0;
          in_data  <= 2'($urandom);
        end
        out_ready <= $urandom_range(2) != 0;
        pick <= $urandom_range(3) == 0;
      end
    end
  end

  // Skid buffer
  int unsigned       skid_checks = 0;
  logic              skid_in_valid;
  logic        [1:0] skid_in_data;
  logic              skid_out_ready;
  logic              skid_pick;
  logic              skid_in_ready;
  logic              skid_out_valid;
  logic              skid_checked;
  logic              skid_taken;

  tme_fv_skid #(
      .Width(2)
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (skid_in_valid),
      .in_data_i  (skid_in_data),
      .out_ready_i(skid_out_ready),
      .pick_i     (skid_pick),
      .in_ready_o (skid_in_ready),
      .out_valid_o(skid_out_valid),
      .checked_o  (skid_checked)
  );

  always @(posedge clk) begin
    skid_taken <= !skid_in_valid || skid_in_ready;
    if (rst_n && skid_checked) skid_checks++;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      skid_in_valid <= 1'b0;
      skid_in_data <= '0;
      skid_out_ready <= 1'b0;
      skid_pick <= 1'b0;
    end else begin
      if (skid_taken) begin
        skid_in_valid <= $urandom_range(3) != 0;
        skid_in_data  <= 2'($urandom);
      end
      skid_out_ready <= $urandom_range(3) != 0;
      skid_pick <= $urandom_range(3) == 0;
    end
  end

  // Read engine with a slave that returns bursts in order per ID, interleaved across IDs
  int unsigned rd_checks = 0;
  logic [RdStreams-1:0] req_valid;
  rd_req_t [RdStreams-1:0] req;
  logic ar_ready;
  logic [AxiIdBits-1:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  logic r_valid;
  logic drop;
  logic rd_pick;
  logic [1:0] pick_stream;
  logic [RdStreams-1:0] req_ready;
  axi_ax_t ar;
  logic ar_valid;
  logic r_ready;
  logic [RdStreams-1:0] beat_valid;
  logic rd_idle;
  logic rd_checked;

  logic [RdStreams-1:0] req_taken;
  logic dropping;
  int unsigned burst_len[RdStreams][$];
  int unsigned burst_beat[RdStreams];
  int unsigned in_flight;

  tme_fv_rd #(
      .Outstanding(Outstanding),
      .AddrWidth  (AddrWidth),
      .TagWidth   (TagWidth)
  ) u_rd (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_i        (req),
      .ar_ready_i   (ar_ready),
      .r_id_i       (r_id),
      .r_resp_i     (r_resp),
      .r_last_i     (r_last),
      .r_valid_i    (r_valid),
      .drop_i       (drop),
      .pick_i       (rd_pick),
      .pick_stream_i(pick_stream),
      .req_ready_o  (req_ready),
      .ar_o         (ar),
      .ar_valid_o   (ar_valid),
      .r_ready_o    (r_ready),
      .beat_valid_o (beat_valid),
      .idle_o       (rd_idle),
      .checked_o    (rd_checked)
  );

  // Slave bookkeeping at the clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RdStreams; s++) begin
        burst_len[s].delete();
        burst_beat[s] = 0;
      end
      in_flight = 0;
      req_taken <= '1;
      dropping  <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        burst_len[ar.id[1:0]].push_back(int'(ar.len));
        in_flight++;
      end
      if (r_valid && r_ready) begin
        if (r_last) begin
          void'(burst_len[r_id[1:0]].pop_front());
          burst_beat[r_id[1:0]] = 0;
          in_flight--;
        end else begin
          burst_beat[r_id[1:0]]++;
        end
      end
      req_taken <= ~req_valid | req_ready | {RdStreams{drop}};
      dropping  <= drop || dropping && !(rd_idle && in_flight == 0);
      if (rd_checked) rd_checks++;
    end
  end

  // Requests, slave responses and drops between the edges
  always @(negedge clk) begin
    int unsigned ready_ids[$];
    int unsigned id;

    if (!rst_n) begin
      req_valid <= '0;
      req <= '0;
      ar_ready <= 1'b0;
      r_valid <= 1'b0;
      r_id <= '0;
      r_last <= 1'b0;
      r_resp <= '0;
      drop <= 1'b0;
      rd_pick <= 1'b0;
      pick_stream <= '0;
    end else begin
      for (int s = 0; s < RdStreams; s++) begin
        if (dropping) begin
          req_valid[s] <= 1'b0;
        end else if (req_taken[s]) begin
          req_valid[s] <= $urandom_range(2) == 0;
          req[s].addr  <= AxiAddrBits'($urandom_range((1 << AddrWidth) - 1)) & ~AxiAddrBits'(15);
          req[s].beats <= 5'($urandom_range(RdMaxBeats, 1));
          req[s].tag   <= 16'($urandom_range((1 << TagWidth) - 1));
        end
      end
      ar_ready <= $urandom_range(3) != 0;
      drop <= !dropping && $urandom_range(1999) == 0;
      rd_pick <= $urandom_range(1) == 0;
      pick_stream <= 2'($urandom);

      ready_ids.delete();
      for (int s = 0; s < RdStreams; s++) begin
        if (burst_len[s].size() != 0) ready_ids.push_back(s);
      end
      if (ready_ids.size() != 0 && $urandom_range(3) != 0) begin
        id = ready_ids[$urandom_range(ready_ids.size()-1)];
        r_valid <= 1'b1;
        r_id <= AxiIdBits'(id);
        r_last <= burst_beat[id] == burst_len[id][0];
        r_resp <= $urandom_range(15) == 0 ? AxiRespSlverr : AxiRespOkay;
      end else begin
        r_valid <= 1'b0;
      end
    end
  end

  // Every wrapper must have checked enough entries for its assertions to mean something
  initial begin
    wait (cycle == Cycles);
    for (int d = 0; d < FifoDepths; d++) begin
      $display("fifo depth %0d: %0d entries followed to the output", d + 1, fifo_checks[d]);
      if (fifo_checks[d] < MinChecks) $error("too few FIFO entries checked at depth %0d", d + 1);
    end
    $display("skid: %0d entries followed to the output", skid_checks);
    if (skid_checks < MinChecks) $error("too few skid entries checked");
    $display("read engine: %0d requests followed to their last beat", rd_checks);
    if (rd_checks < MinChecks / 2) $error("too few read requests checked");
    $finish;
  end

endmodule
