// Bi-prediction of the 2Nx2N PUs of the large build
//
// We take a beat of four 8x8 blocks only when both lanes offer one, run each block through its
// own tme_bi_block, and add the block SADs and SATDs up per entry. A beat is either four blocks
// of one PU, summed into the running entry, or four 8x8 PUs, each its own result. Results land
// in one of two buffers of 85 entries, split over four RAMs by entry modulo four so the four 8x8
// results of a beat are written in one cycle. A done token follows the last write of a CTU, and
// tme_out reads and releases the buffer as it does the lanes' results.
module tme_bi
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgLarge,
    localparam int unsigned Slots = Cfg.FmeRate / 64
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  job_t                                         job_i,
    input  logic                                         job_start_i,
    input  logic                                         abort_i,
    input  logic       [            1:0]                 valid_i,
    output logic       [            1:0]                 ready_o,
    input  bi_block_t  [            1:0][     Slots-1:0] block_i,
    input  logic       [            1:0][LambdaBits-1:0] lambda_i,
    input  logic       [BiEntryBits-1:0]                 res_addr_i,
    output bi_result_t                                   res_o,
    input  logic                                         res_release_i,
    output logic                                         done_valid_o,
    input  logic                                         done_ready_i,
    output logic                                         idle_o
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BeatsPerCtu = BiBlocks / Slots;
  localparam int unsigned BeatBits = $clog2(BeatsPerCtu);
  localparam int unsigned BlockLatency = 11;
  localparam int unsigned SumStage = BlockLatency + 1;
  localparam int unsigned WordBits = 5;
  localparam int unsigned RamDepth = 2 ** (WordBits + 1);
  localparam int unsigned SadSumBits = 22;
  localparam int unsigned SatdSumBits = 23;
  localparam int unsigned RateBits = 20;
  localparam logic [BiEntryBits-1:0] LastEntry = BiEntryBits'(BiEntries - 1);

  if (Slots != Banks) begin : g_bad_slots
    $error("tme_bi: the bank split needs four blocks a beat");
  end

  typedef struct packed {
    logic [BiEntryBits-1:0]     entry;
    logic                       first;
    logic                       last;
    logic signed [BiMvBits-1:0] mv0_x;
    logic signed [BiMvBits-1:0] mv0_y;
    logic signed [BiMvBits-1:0] mv1_x;
    logic signed [BiMvBits-1:0] mv1_y;
    logic [MvdBitsWidth:0]      bits;
  } slot_tag_t;

  typedef struct packed {
    logic                  buffer;
    logic                  ctu_end;
    logic [LambdaBits-1:0] lambda;
    slot_tag_t [Slots-1:0] slot;
  } beat_tag_t;

  // Stored result; MVs stay within 12 bits, as the record carries them
  typedef struct packed {
    logic                       valid;
    logic signed [BiMvBits-1:0] mv0_x;
    logic signed [BiMvBits-1:0] mv0_y;
    logic signed [BiMvBits-1:0] mv1_x;
    logic signed [BiMvBits-1:0] mv1_y;
    logic [BiSadBits-1:0]       sad;
    logic [BiSatdBits-1:0]      satd;
    logic [BiCostBits-1:0]      cost;
  } stored_t;

  typedef struct packed {
    logic [BiEntryBits-1:0] entry;
    stored_t                word;
  } write_t;

  // Job fields
  logic active_q;
  logic bit10_q;
  logic metric_sad_q;
  logic [9:0] limit_q;
  logic flush;

  assign flush = job_start_i || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bit10_q <= 1'b0;
      metric_sad_q <= 1'b0;
      limit_q <= '0;
    end else if (job_start_i) begin
      active_q <= job_i.bi && !abort_i;
      bit10_q <= job_i.bit10;
      metric_sad_q <= job_i.metric_sad;
      limit_q <= job_i.bit10 ? {job_i.satd_clip, 2'b00} : {2'b00, job_i.satd_clip};
    end else if (abort_i) begin
      active_q <= 1'b0;
    end
  end

  // Beat intake and buffer accounting
  logic accept;
  logic ctu_start;
  logic ctu_written;
  logic [BeatBits-1:0] beat_q;
  logic in_buffer_q;
  logic read_buffer_q;
  logic [1:0] held_q;
  logic [1:0] full_q;
  logic [1:0] pending_q;
  logic done_take;

  assign ctu_start = beat_q == '0;
  assign accept = valid_i[0] && valid_i[1] && active_q && !abort_i && (!ctu_start || held_q < 2'd2);
  assign ready_o = {2{accept}};
  assign done_valid_o = pending_q != '0;
  assign done_take = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      in_buffer_q <= 1'b0;
      pending_q <= '0;
    end else if (flush) begin
      beat_q <= '0;
      in_buffer_q <= 1'b0;
      pending_q <= '0;
    end else begin
      if (accept) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == BeatBits'(BeatsPerCtu - 1)) in_buffer_q <= !in_buffer_q;
      end
      pending_q <= pending_q + 2'(ctu_written) - 2'(done_take);
    end
  end

  // An abort keeps the read side, because tme_out finishes a record that it has begun to send
  // and reads its entries after the abort. Only a job start frees the buffers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_buffer_q <= 1'b0;
      held_q <= '0;
      full_q <= '0;
    end else if (job_start_i) begin
      read_buffer_q <= 1'b0;
      held_q <= '0;
      full_q <= '0;
    end else begin
      if (res_release_i) read_buffer_q <= !read_buffer_q;
      held_q <= held_q + 2'(accept && ctu_start) - 2'(res_release_i);
      full_q <= full_q + 2'(ctu_written) - 2'(res_release_i);
    end
  end

  // Tags of the beats in flight
  logic [SumStage:1] valid_q;
  beat_tag_t [BlockLatency:1] tag_q;
  beat_tag_t tag_in;

  always_comb begin
    tag_in = '0;
    tag_in.buffer = in_buffer_q;
    tag_in.ctu_end = beat_q == BeatBits'(BeatsPerCtu - 1);
    tag_in.lambda = lambda_i[0];
    for (int s = 0; s < Slots; s++) begin
      tag_in.slot[s].entry = block_i[0][s].entry;
      tag_in.slot[s].first = block_i[0][s].first;
      tag_in.slot[s].last = block_i[0][s].last;
      tag_in.slot[s].mv0_x = block_i[0][s].mv.x[BiMvBits-1:0];
      tag_in.slot[s].mv0_y = block_i[0][s].mv.y[BiMvBits-1:0];
      tag_in.slot[s].mv1_x = block_i[1][s].mv.x[BiMvBits-1:0];
      tag_in.slot[s].mv1_y = block_i[1][s].mv.y[BiMvBits-1:0];
      tag_in.slot[s].bits = (MvdBitsWidth + 1)'(block_i[0][s].mvd_bits) +
          (MvdBitsWidth + 1)'(block_i[1][s].mvd_bits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SumStage-1:1], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) tag_q[1] <= tag_in;
    for (int stage = 2; stage <= BlockLatency; stage++) tag_q[stage] <= tag_q[stage-1];
  end

  // Block datapaths; the source comes from lane 0, both lanes carry the same
  logic [Slots-1:0][15:0] block_sad;
  logic [Slots-1:0][16:0] block_satd;

  for (genvar s = 0; s < Slots; s++) begin : g_block
    tme_bi_block u_block (
        .clk_i  (clk_i),
        .bit10_i(bit10_q),
        .limit_i(limit_q),
        .pred0_i(block_i[0][s].pred),
        .pred1_i(block_i[1][s].pred),
        .src_i  (block_i[0][s].src),
        .sad_o  (block_sad[s]),
        .satd_o (block_satd[s])
    );
  end

  // Beat sums and rate products
  logic [17:0] beat_sad_q;
  logic [18:0] beat_satd_q;
  logic [Slots-1:0][15:0] slot_sad_q;
  logic [Slots-1:0][16:0] slot_satd_q;
  logic [Slots-1:0][LambdaBits+MvdBitsWidth:0] product_q;
  beat_tag_t sum_tag_q;

  always_ff @(posedge clk_i) begin
    beat_sad_q <= 18'(block_sad[0]) + 18'(block_sad[1]) + 18'(block_sad[2]) + 18'(block_sad[3]);
    beat_satd_q <= 19'(block_satd[0]) + 19'(block_satd[1]) + 19'(block_satd[2]) +
        19'(block_satd[3]);
    slot_sad_q <= block_sad;
    slot_satd_q <= block_satd;
    for (int s = 0; s < Slots; s++) begin
      product_q[s] <= (LambdaBits + MvdBitsWidth + 1)'(tag_q[BlockLatency].lambda) *
          (LambdaBits + MvdBitsWidth + 1)'(tag_q[BlockLatency].slot[s].bits);
    end
    sum_tag_q <= tag_q[BlockLatency];
  end

  // Entry sums. A beat whose first block does not end its entry belongs to one PU and adds to
  // the running sums; otherwise each block is an 8x8 PU of its own.
  logic whole_pu;
  logic [SadSumBits-1:0] acc_sad_q;
  logic [SatdSumBits-1:0] acc_satd_q;
  logic [SadSumBits-1:0] acc_sad;
  logic [SatdSumBits-1:0] acc_satd;
  logic [Slots-1:0] entry_valid_q;
  logic [Slots-1:0][SadSumBits-1:0] entry_sad_q;
  logic [Slots-1:0][SatdSumBits-1:0] entry_satd_q;
  logic [Slots-1:0][RateBits-1:0] rate_q;
  beat_tag_t entry_tag_q;

  assign whole_pu = !sum_tag_q.slot[0].last;
  assign acc_sad  = (sum_tag_q.slot[0].first ? '0 : acc_sad_q) + SadSumBits'(beat_sad_q);
  assign acc_satd = (sum_tag_q.slot[0].first ? '0 : acc_satd_q) + SatdSumBits'(beat_satd_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (flush) begin
      entry_valid_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        entry_valid_q[s] <= valid_q[SumStage] &&
            (whole_pu ? (s == Slots - 1 && sum_tag_q.slot[s].last) : 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[SumStage] && whole_pu) begin
      acc_sad_q  <= acc_sad;
      acc_satd_q <= acc_satd;
    end
    for (int s = 0; s < Slots; s++) begin
      entry_sad_q[s] <= SadSumBits'(slot_sad_q[s]);
      entry_satd_q[s] <= SatdSumBits'(slot_satd_q[s]);
      rate_q[s] <= RateBits'((product_q[s] + 24'd8) >> 4);
    end
    if (whole_pu) begin
      entry_sad_q[Slots-1]  <= acc_sad;
      entry_satd_q[Slots-1] <= acc_satd;
    end
    entry_tag_q <= sum_tag_q;
  end

  // Shift to 8-bit units and cost
  logic [Slots-1:0] cost_valid_q;
  write_t [Slots-1:0] cost_q;
  logic cost_ctu_end_q;
  logic cost_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q   <= '0;
      cost_ctu_end_q <= 1'b0;
    end else if (flush) begin
      cost_valid_q   <= '0;
      cost_ctu_end_q <= 1'b0;
    end else begin
      cost_valid_q   <= entry_valid_q;
      cost_ctu_end_q <= entry_valid_q[Slots-1] && entry_tag_q.ctu_end;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      logic [ SadSumBits-1:0] sad;
      logic [SatdSumBits-1:0] satd;
      sad  = bit10_q ? entry_sad_q[s] >> 2 : entry_sad_q[s];
      satd = bit10_q ? entry_satd_q[s] >> 2 : entry_satd_q[s];
      cost_q[s].entry <= entry_tag_q.slot[s].entry;
      cost_q[s].word.valid <= 1'b1;
      cost_q[s].word.mv0_x <= entry_tag_q.slot[s].mv0_x;
      cost_q[s].word.mv0_y <= entry_tag_q.slot[s].mv0_y;
      cost_q[s].word.mv1_x <= entry_tag_q.slot[s].mv1_x;
      cost_q[s].word.mv1_y <= entry_tag_q.slot[s].mv1_y;
      cost_q[s].word.sad <= BiSadBits'(sad);
      cost_q[s].word.satd <= BiSatdBits'(satd);
      cost_q[s].word.cost <= BiCostBits'((metric_sad_q ? SatdSumBits'(sad) : satd) +
          SatdSumBits'(rate_q[s]));
    end
    cost_buffer_q <= entry_tag_q.buffer;
  end

  // RAM writes, each result to the bank of its entry modulo four
  logic [Banks-1:0] wr_en_q;
  logic [Banks-1:0][WordBits:0] wr_addr_q;
  stored_t [Banks-1:0] wr_data_q;
  logic written_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
      written_end_q <= 1'b0;
    end else if (flush) begin
      wr_en_q <= '0;
      written_end_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        logic hit;
        hit = 1'b0;
        for (int s = 0; s < Slots; s++) begin
          hit |= cost_valid_q[s] && cost_q[s].entry[1:0] == 2'(bank);
        end
        wr_en_q[bank] <= hit;
      end
      written_end_q <= cost_ctu_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int s = 0; s < Slots; s++) begin
        if (cost_valid_q[s] && cost_q[s].entry[1:0] == 2'(bank)) begin
          wr_addr_q[bank] <= {cost_buffer_q, cost_q[s].entry[BiEntryBits-1:2]};
          wr_data_q[bank] <= cost_q[s].word;
        end
      end
    end
  end

  // The token is raised the cycle after the last write, once the word is in the RAM
  assign ctu_written = written_end_q;

  // Result buffers and reads, one cycle after the address
  stored_t [Banks-1:0] rd_data;
  logic [1:0] rd_bank_q;
  logic rd_en;

  assign rd_en = full_q != '0;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    tme_ram_1r1w #(
        .Depth(RamDepth),
        .Width($bits(stored_t))
    ) u_results (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q[bank]),
        .wr_addr_i(wr_addr_q[bank]),
        .wr_data_i(wr_data_q[bank]),
        .rd_en_i  (rd_en),
        .rd_addr_i({read_buffer_q, res_addr_i[BiEntryBits-1:2]}),
        .rd_data_o(rd_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else begin
      rd_bank_q <= res_addr_i[1:0];
    end
  end

  always_comb begin
    stored_t word;
    word = rd_data[rd_bank_q];
    res_o = '0;
    res_o.valid = word.valid;
    res_o.mv_l0.x = QmvBits'(word.mv0_x);
    res_o.mv_l0.y = QmvBits'(word.mv0_y);
    res_o.mv_l1.x = QmvBits'(word.mv1_x);
    res_o.mv_l1.y = QmvBits'(word.mv1_y);
    res_o.sad = word.sad;
    res_o.satd = word.satd;
    res_o.cost = word.cost;
  end

  always_comb begin
    idle_o = valid_q == '0 && entry_valid_q == '0 && cost_valid_q == '0 && wr_en_q == '0 &&
        !written_end_q;
  end

  // Lane 1's source and the entry fields past lane 0 are checked, not used
  logic unused_lane1;
  always_comb begin
    unused_lane1 = ^{lambda_i[1], job_i, entry_tag_q.lambda};
    for (int s = 0; s < Slots; s++) begin
      unused_lane1 ^= ^{block_i[0][s].valid, block_i[1][s].valid, block_i[1][s].entry,
                        block_i[1][s].first, block_i[1][s].last, block_i[1][s].src};
      unused_lane1 ^= ^{block_i[0][s].mv.x[QmvBits-1:BiMvBits],
                        block_i[0][s].mv.y[QmvBits-1:BiMvBits],
                        block_i[1][s].mv.x[QmvBits-1:BiMvBits],
                        block_i[1][s].mv.y[QmvBits-1:BiMvBits]};
    end
  end

  // Expected next entry and results written per CTU, for the assertions
  logic [BiEntryBits-1:0] next_entry_q;
  logic entry_open_q;
  logic [BiEntryBits-1:0] written_q;
  logic [2:0] write_count;

  always_comb begin
    write_count = '0;
    for (int bank = 0; bank < Banks; bank++) write_count += 3'(wr_en_q[bank]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_entry_q <= '0;
      entry_open_q <= 1'b0;
      written_q <= '0;
    end else if (flush) begin
      next_entry_q <= '0;
      entry_open_q <= 1'b0;
      written_q <= '0;
    end else begin
      if (accept) entry_open_q <= !block_i[0][Slots-1].last;
      if (accept && block_i[0][Slots-1].last) begin
        next_entry_q <= (block_i[0][Slots-1].entry == LastEntry) ? '0 :
            block_i[0][Slots-1].entry + 1'b1;
      end else if (accept) begin
        next_entry_q <= block_i[0][Slots-1].entry;
      end
      written_q <= written_end_q ? '0 : written_q + BiEntryBits'(write_count);
    end
  end

  // Assertions
  a_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o != '0 |-> valid_i == 2'b11)
  else $error("tme_bi: beat taken without both lanes");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_check
    a_offer_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                     valid_i[lane] && !ready_o[lane] |=> valid_i[lane] && $stable(
        block_i[lane]
    ))
    else $error("tme_bi: lane %0d withdrew or changed its beat", lane);
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    a_lanes_paired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     accept |-> block_i[1][s].entry == block_i[0][s].entry &&
                         block_i[1][s].first == block_i[0][s].first &&
                         block_i[1][s].last == block_i[0][s].last &&
                         block_i[1][s].src == block_i[0][s].src)
    else $error("tme_bi: lanes offer different blocks in slot %0d", s);

    if (s > 0) begin : g_inner
      a_beat_shape :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       accept |-> (block_i[0][0].last ?
                           block_i[0][s].first && block_i[0][s].last &&
                           block_i[0][s].entry == block_i[0][0].entry + BiEntryBits'(s) :
                           !block_i[0][s].first && block_i[0][s-1].last == 1'b0 &&
                           block_i[0][s].entry == block_i[0][0].entry))
      else $error("tme_bi: beat mixes PUs in slot %0d", s);
    end
  end

  a_entry_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> block_i[0][0].entry == next_entry_q &&
                       block_i[0][0].first == !entry_open_q)
  else $error("tme_bi: entry %0d out of order, expected %0d", block_i[0][0].entry, next_entry_q);

  a_ctu_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && beat_q == BeatBits'(BeatsPerCtu - 1) |->
                       block_i[0][Slots-1].entry == LastEntry && block_i[0][Slots-1].last)
  else $error("tme_bi: CTU does not end with entry %0d", LastEntry);

  a_all_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   written_end_q |-> written_q + BiEntryBits'(write_count) == BiEntryBits'(BiEntries))
  else $error("tme_bi: %0d results written for a CTU", written_q + BiEntryBits'(write_count));

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_release_i |-> full_q != '0)
  else $error("tme_bi: release with no result held");

  a_buffers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   held_q <= 2'd2 && full_q <= held_q && pending_q <= full_q)
  else $error("tme_bi: buffer counts out of range");

  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   done_valid_o && !done_ready_i |=> done_valid_o)
  else $error("tme_bi: done token withdrawn");

endmodule
