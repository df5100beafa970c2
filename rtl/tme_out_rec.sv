// Result reader and record packer of the output stage
//
// The reader owns the result ports of the lanes. A gather reads the sixteen 16x16 2Nx2N results
// of every lane for the field and line buffer, and a record run reads every lane entry in PU order
// while it streams the record. Beats are issued against credits of a small output FIFO, so the
// two-cycle result latency never stalls a ready sink and nothing is lost under back-pressure.
module tme_out_rec
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type rec_req_t = tme_pkg::rec_req_t,
    parameter type rec_rsp_t = tme_pkg::rec_rsp_t,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          abort_i,
    input  logic                                          gather_i,
    input  logic                                          record_i,
    input  logic       [            2:0][ RecordBits-1:0] header_i,
    input  logic                                          marked_i,
    input  logic       [      Lanes-1:0]                  lane_en_i,
    input  logic                                          bi_en_i,
    input  logic                                          amp_i,
    input  logic                                          refine_i,
    input  logic       [            3:0]                  room_x_i,
    input  logic       [            3:0]                  room_y_i,
    output logic       [      Lanes-1:0][PuIndexBits-1:0] res_addr_o,
    input  pu_result_t [      Lanes-1:0]                  res_i,
    output logic       [BiEntryBits-1:0]                  bi_addr_o,
    input  bi_result_t                                    bi_res_i,
    output qmv_t       [      Lanes-1:0][           15:0] mv16_o,
    output rec_req_t                                      rec_req_o,
    input  rec_rsp_t                                      rec_rsp_i,
    output logic                                          tlast_done_o,
    output logic                                          marked_done_o,
    output logic                                          idle_o
);

  localparam int unsigned PusPerCu = Cfg.PusPerD;
  localparam int unsigned RecordBiEntries = Cfg.Bi ? BiEntries : 1;
  localparam int unsigned BiSlots = 128;
  localparam int unsigned PuSlots = 2 ** PuIndexBits;
  localparam int unsigned LaneBeats = Lanes * Cfg.PusPerLane;
  localparam int unsigned BeatBits = $clog2(Cfg.RecordBeats);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned HeaderBeats = 3;

  if (HeaderBeats + LaneBeats + (Cfg.Bi ? BiEntries : 0) != Cfg.RecordBeats) begin : g_bad_length
    $error("tme_out_rec: record length does not match the PU count");
  end

  // CU of a lane PU, in units of 8 samples inside the CTU
  typedef struct packed {
    logic [2:0] x;
    logic [2:0] y;
    logic [3:0] size;
    logic       amp;
  } pu_geom_t;

  typedef enum logic [1:0] {
    KindHeader,
    KindLane,
    KindBi,
    KindGather
  } kind_e;

  typedef struct packed {
    logic                   valid;
    kind_e                  kind;
    logic                   lane;
    logic [PuIndexBits-1:0] index;
    logic                   last;
  } stage_t;

  typedef struct packed {
    logic                  marked;
    logic                  last;
    logic [RecordBits-1:0] data;
  } beat_t;

  // Table builders run only at elaboration, so they stay out of line coverage
  // verilator coverage_off
  function automatic pu_geom_t geom_of(int unsigned p);
    pu_geom_t geom;
    int unsigned q;
    int unsigned r;
    int unsigned qx;
    int unsigned qy;
    int unsigned cu;
    geom = '0;
    if (p < PusPerCu) begin
      geom.size = 4'd8;
      geom.amp  = p >= 5;
      return geom;
    end
    q  = (p - PusPerCu) / Cfg.PusPerQuarter;
    r  = (p - PusPerCu) % Cfg.PusPerQuarter;
    qx = 4 * (q % 2);
    qy = 4 * (q / 2);
    if (r < PusPerCu) begin
      geom.x = 3'(qx);
      geom.y = 3'(qy);
      geom.size = 4'd4;
      geom.amp = r >= 5;
    end else if (r < 5 * PusPerCu) begin
      cu = (r - PusPerCu) / PusPerCu;
      geom.x = 3'(qx + 2 * (cu % 2));
      geom.y = 3'(qy + 2 * (cu / 2));
      geom.size = 4'd2;
      geom.amp = ((r - PusPerCu) % PusPerCu) >= 5;
    end else begin
      cu = r - 5 * PusPerCu;
      geom.x = 3'(qx + (cu % 2) + 2 * ((cu / 4) % 2));
      geom.y = 3'(qy + ((cu / 2) % 2) + 2 * (cu / 8));
      geom.size = 4'd1;
    end
    return geom;
  endfunction

  function automatic pu_geom_t [PuSlots-1:0] geom_table();
    pu_geom_t [PuSlots-1:0] table_out;
    table_out = '0;
    for (int unsigned p = 0; p < Cfg.PusPerLane; p++) table_out[p] = geom_of(p);
    return table_out;
  endfunction

  // Lane PU index of each bi-prediction entry
  function automatic logic [BiSlots-1:0][PuIndexBits-1:0] bi_table();
    logic [BiSlots-1:0][PuIndexBits-1:0] table_out;
    table_out = '0;
    for (int unsigned e = 1; e < RecordBiEntries; e++) begin
      int unsigned k;
      int unsigned w;
      int unsigned base;
      k = (e - 1) / 21;
      w = (e - 1) % 21;
      base = PusPerCu + k * Cfg.PusPerQuarter;
      table_out[e] = PuIndexBits'((w < 5) ? base + PusPerCu * w : base + 5 * PusPerCu + w - 5);
    end
    return table_out;
  endfunction

  // Lane PU index of the 16x16 2Nx2N PU over each block, blocks in raster order
  function automatic logic [15:0][PuIndexBits-1:0] block_table();
    logic [15:0][PuIndexBits-1:0] table_out;
    for (int unsigned b = 0; b < 16; b++) begin
      int unsigned quarter;
      int unsigned cu;
      quarter = (b % 4) / 2 + 2 * (b / 8);
      cu = (b % 2) + 2 * ((b / 4) % 2);
      table_out[b] = PuIndexBits'(PusPerCu + quarter * Cfg.PusPerQuarter + PusPerCu * (1 + cu));
    end
    return table_out;
  endfunction

  // verilator coverage_on

  // Tables are padded to a power of two so that no index passes their end
  localparam pu_geom_t [PuSlots-1:0] Geom = geom_table();
  localparam logic [BiSlots-1:0][PuIndexBits-1:0] BiPu = bi_table();
  localparam logic [15:0][PuIndexBits-1:0] BlockPu = block_table();

  // Issue state
  logic gather_q;
  logic [3:0] gather_index_q;
  logic active_q;
  kind_e section_q;
  logic lane_q;
  logic [PuIndexBits-1:0] index_q;
  logic [BeatBits-1:0] beat_q;
  logic discard_q;
  logic offered_q;
  logic [2:0] credits_used_q;
  logic issue;
  logic last_beat;
  stage_t issued;
  stage_t stage1_q;
  stage_t stage2_q;
  logic inside2_q;
  logic amp2_q;
  logic [PuIndexBits-1:0] next_addr;

  // Output FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  beat_t fifo_in;
  logic fifo_out_valid;
  logic fifo_out_ready;
  beat_t fifo_out;
  logic tvalid;
  logic handshake;
  logic commit;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;
  logic unused_count;

  assign unused_count = ^{fifo_count, bi_res_i.valid, bi_res_i.mv_l0.x[QmvBits-1:BiMvBits],
                          bi_res_i.mv_l0.y[QmvBits-1:BiMvBits], bi_res_i.mv_l1.x[QmvBits-1:BiMvBits],
                          bi_res_i.mv_l1.y[QmvBits-1:BiMvBits]};

  assign last_beat = beat_q == BeatBits'(Cfg.RecordBeats - 1);
  assign issue = active_q && !discard_q && (credits_used_q < 3'(FifoDepth));

  // Next beat of the record
  always_comb begin
    issued = '0;
    next_addr = '0;
    if (gather_q) begin
      issued.valid = 1'b1;
      issued.kind = KindGather;
      issued.index = PuIndexBits'(gather_index_q);
      next_addr = BlockPu[gather_index_q];
    end else if (issue) begin
      issued.valid = 1'b1;
      issued.kind = section_q;
      issued.lane = lane_q;
      issued.last = last_beat;
      issued.index = (section_q == KindBi) ? BiPu[index_q[6:0]] : index_q;
      next_addr = index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= 1'b0;
      gather_index_q <= '0;
      active_q <= 1'b0;
      section_q <= KindHeader;
      lane_q <= '0;
      index_q <= '0;
      beat_q <= '0;
    end else begin
      // Gather
      if (gather_i && !abort_i) begin
        gather_q <= 1'b1;
        gather_index_q <= '0;
      end else if (gather_q) begin
        gather_index_q <= gather_index_q + 1'b1;
        if (gather_index_q == 4'd15) gather_q <= 1'b0;
      end

      // Record sequence
      if (record_i && !abort_i) begin
        active_q <= 1'b1;
        section_q <= KindHeader;
        lane_q <= '0;
        index_q <= '0;
        beat_q <= '0;
      end else if (abort_i && !commit) begin
        active_q <= 1'b0;
      end else if (issue) begin
        beat_q  <= beat_q + 1'b1;
        index_q <= index_q + 1'b1;
        if (last_beat) active_q <= 1'b0;
        case (section_q)
          KindHeader: begin
            if (index_q == PuIndexBits'(HeaderBeats - 1)) begin
              section_q <= KindLane;
              index_q   <= '0;
            end
          end
          KindLane: begin
            if (index_q == PuIndexBits'(Cfg.PusPerLane - 1)) begin
              index_q <= '0;
              if (32'(lane_q) == Lanes - 1) begin
                section_q <= KindBi;
              end else begin
                lane_q <= lane_q + 1'b1;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Result address, one cycle ahead of the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_addr_o <= '0;
      bi_addr_o <= '0;
      stage1_q <= '0;
      stage2_q <= '0;
      inside2_q <= 1'b0;
      amp2_q <= 1'b0;
    end else begin
      if (issued.valid) begin
        for (int lane = 0; lane < Lanes; lane++) res_addr_o[lane] <= next_addr;
        bi_addr_o <= BiEntryBits'(next_addr);
      end
      stage1_q <= issued;
      stage2_q <= stage1_q;
      inside2_q <= ({1'b0, Geom[stage1_q.index].x} + Geom[stage1_q.index].size <= room_x_i) &&
          ({1'b0, Geom[stage1_q.index].y} + Geom[stage1_q.index].size <= room_y_i);
      amp2_q <= Geom[stage1_q.index].amp;
    end
  end

  // Gathered 16x16 results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mv16_o <= '0;
    end else if (stage2_q.valid && stage2_q.kind == KindGather) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        mv16_o[lane][stage2_q.index[3:0]] <= res_i[lane].mv;
      end
    end
  end

  // Beat assembly
  always_comb begin
    entry_t entry;
    bi_entry_t bi_entry;
    pu_result_t result;
    logic lane_on;
    logic has_result;
    logic has_bi;
    logic [RecordBits-1:0] header;

    result  = res_i[0];
    lane_on = lane_en_i[0];
    if (Lanes > 1 && stage2_q.lane) begin
      result  = res_i[Lanes-1];
      lane_on = lane_en_i[Lanes-1];
    end
    has_result = (stage2_q.kind == KindLane) && lane_on && !marked_i && (!amp2_q || amp_i);
    entry = '0;
    entry.pu_index = stage2_q.index;
    entry.in_picture = inside2_q;
    if (has_result) begin
      entry.mv = result.mv;
      entry.sad = result.sad;
      entry.satd = result.satd;
      entry.cost = result.cost;
      entry.valid = 1'b1;
      entry.refined = result.refined;
      entry.satd_valid = result.satd_valid;
    end

    has_bi = (stage2_q.kind == KindBi) && bi_en_i && !marked_i;
    bi_entry = '0;
    bi_entry.pu_index = stage2_q.index;
    bi_entry.in_picture = inside2_q;
    if (has_bi) begin
      bi_entry.l0_x = bi_res_i.mv_l0.x[BiMvBits-1:0];
      bi_entry.l0_y = bi_res_i.mv_l0.y[BiMvBits-1:0];
      bi_entry.l1_x = bi_res_i.mv_l1.x[BiMvBits-1:0];
      bi_entry.l1_y = bi_res_i.mv_l1.y[BiMvBits-1:0];
      bi_entry.sad = bi_res_i.sad;
      bi_entry.satd = bi_res_i.satd;
      bi_entry.cost = bi_res_i.cost;
      bi_entry.valid = 1'b1;
      bi_entry.refined = refine_i;
      bi_entry.satd_valid = 1'b1;
    end

    fifo_in = '0;
    fifo_in.marked = marked_i;
    fifo_in.last = stage2_q.last;
    case (stage2_q.index[1:0])
      2'd0: header = header_i[0];
      2'd1: header = header_i[1];
      default: header = header_i[2];
    endcase
    case (stage2_q.kind)
      KindHeader: fifo_in.data = header;
      KindBi: fifo_in.data = bi_entry;
      default: fifo_in.data = entry;
    endcase
    fifo_in_valid = stage2_q.valid && (stage2_q.kind != KindGather);
  end

  tme_fifo #(
      .T    (beat_t),
      .Depth(FifoDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // Stream port, a record that was never offered is dropped on abort
  assign tvalid = fifo_out_valid && !discard_q;
  assign fifo_out_ready = discard_q || rec_rsp_i.tready;
  assign handshake = tvalid && rec_rsp_i.tready;
  assign commit = offered_q || tvalid;

  always_comb begin
    rec_req_o = '0;
    rec_req_o.tvalid = tvalid;
    rec_req_o.tdata = fifo_out.data;
    rec_req_o.tlast = fifo_out.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
      discard_q <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      credits_used_q <= credits_used_q + 3'(issue) - 3'(fifo_out_valid && fifo_out_ready);
      if (abort_i && !commit && (active_q || credits_used_q != '0)) begin
        discard_q <= 1'b1;
      end else if (discard_q && credits_used_q == '0) begin
        discard_q <= 1'b0;
      end
      if (handshake && fifo_out.last) begin
        offered_q <= 1'b0;
      end else if (tvalid) begin
        offered_q <= 1'b1;
      end
    end
  end

  assign tlast_done_o = handshake && fifo_out.last;
  assign marked_done_o = tlast_done_o && fifo_out.marked;
  assign idle_o = !gather_q && !active_q && !discard_q && (credits_used_q == '0) &&
      !stage1_q.valid && !stage2_q.valid;

  // Assertions
  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_in_valid |-> fifo_in_ready)
  else $error("tme_out_rec: beat issued without a credit");

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gather_q && active_q))
  else $error("tme_out_rec: gather during a record");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gather_i || record_i) |-> idle_o)
  else $error("tme_out_rec: start while busy");

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_req_o.tvalid && !rec_rsp_i.tready |=> rec_req_o.tvalid && $stable(
      rec_req_o.tdata
  ) && $stable(
      rec_req_o.tlast
  ))
  else $error("tme_out_rec: TVALID dropped or TDATA changed before TREADY");

  a_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_used_q <= 3'(FifoDepth))
  else $error("tme_out_rec: credit count past the FIFO depth");

endmodule
