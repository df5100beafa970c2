// Predictors, trackers and results of one search lane
//
// When the sequencer asks for a CTU's predictors, we wait until the row above has written the
// line-buffer entries this CTU reads, then form the left, above and temporal predictors of the
// five units one unit per cycle and fix the MVPs and lambda for the CTU. Only CTUs of the job's
// tile serve as neighbours, and the line buffer and the marks are indexed from the tile's first
// column. During the search every candidate is costed and tracked, and at the end of the search
// the trackers are copied into the free half of a double-buffered result RAM, which the output
// stage reads and releases.
module tme_mvp
  import tme_pkg::*;
#(
    parameter tme_cfg_t    Cfg  = TmeCfgSmall,
    parameter int unsigned Lane = 0
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  job_t                                                 job_i,
    input  logic                                                 job_start_i,
    input  logic                                                 abort_i,
    input  logic                                                 start_valid_i,
    input  fetch_info_t                                          fetch_i,
    output unit_start_t  [         NumUnits-1:0]                 start_o,
    output logic                                                 start_ready_o,
    output imv_t         [         NumUnits-1:0]                 prior_o,
    output logic                                                 track_valid_o,
    output unit_e                                                track_unit_o,
    input  logic                                                 end_valid_i,
    output logic                                                 end_ready_o,
    input  logic                                                 pu_valid_i,
    input  cand_tag_t                                            pu_tag_i,
    input  logic         [Cfg.PusPerQuarter-1:0][RawSadBits-1:0] pu_sad_i,
    output logic         [                  5:0]                 lambda_qp_o,
    input  logic         [       LambdaBits-1:0]                 lambda_i,
    input  logic                                                 mark_valid_i,
    input  mark_t                                                mark_i,
    input  logic                                                 line_valid_i,
    input  line_update_t                                         line_i,
    input  logic                                                 line_done_i,
    output search_info_t                                         info_o,
    input  logic         [      PuIndexBits-1:0]                 res_addr_i,
    output pu_result_t                                           res_o,
    input  logic                                                 res_release_i
);

  localparam int unsigned Pus = Cfg.PusPerQuarter;
  localparam int unsigned PusD = Cfg.PusPerD;
  localparam int unsigned PusLane = Cfg.PusPerLane;
  localparam int unsigned IndexBits = $clog2(Pus);
  localparam int unsigned CountBits = $clog2(MaxTileCtuCols * MaxCtuRows + 1);
  localparam int unsigned LineAddrBits = $clog2(MaxTileBlockCols);
  localparam int unsigned TileColBits = $clog2(MaxTileCtuCols);
  localparam int unsigned LineEntryBits = 2 * ImvBits;
  localparam int unsigned ResultBits = $bits(imv_t) + RawSadBits + CostBits;
  localparam int unsigned ResultDepth = PusLane;
  localparam int unsigned ResultAddrBits = $clog2(ResultDepth);
  localparam int unsigned ScaledBits = 2 * QmvBits;
  localparam int unsigned UnitCodes = 2 ** $bits(unit_e);
  localparam int unsigned FactorHalfBits = QmvBits / 2;
  localparam int unsigned LowBits = QmvBits + FactorHalfBits + 1;
  localparam int unsigned HighBits = QmvBits + FactorHalfBits;
  localparam logic [5:0] MaxQp = 6'(NumQp - 1);
  localparam logic signed [ImvBits-1:0] PredMax = {1'b0, {(ImvBits - 1) {1'b1}}};
  localparam logic signed [ImvBits-1:0] PredMin = {1'b1, {(ImvBits - 1) {1'b0}}};

  typedef enum logic [1:0] {
    StartIdle,
    StartUnits,
    StartLast,
    StartReady
  } start_state_e;

  typedef struct packed {
    imv_t                  mv;
    logic [RawSadBits-1:0] sad;
    logic [CostBits-1:0]   cost;
  } result_word_t;

  // Quarter-sample predictor to the integer start base, (p + 2) >>> 2. It is formed wider than the
  // predictor because the largest temporal predictor (2047) would otherwise wrap.
  function automatic imv_t to_integer(imv_t value);
    imv_t result;
    result.x = ImvBits'((int'(value.x) + 2) >>> 2);
    result.y = ImvBits'((int'(value.y) + 2) >>> 2);
    return result;
  endfunction

  // Temporal scaling, (v * f + 128) >>> 8 clamped to the predictor range
  function automatic logic signed [ImvBits-1:0] scale_round(logic signed [ScaledBits-1:0] product);
    logic signed [ScaledBits-1:0] rounded;
    rounded = (product + 128) >>> 8;
    if (rounded > ScaledBits'(PredMax)) return PredMax;
    if (rounded < ScaledBits'(PredMin)) return PredMin;
    return rounded[ImvBits-1:0];
  endfunction

  // Tile columns of the line-buffer writes and the marks
  logic [LineAddrBits-1:0] line_col;
  logic [ TileColBits-1:0] mark_col;

  assign line_col = LineAddrBits'(line_i.block_col - {job_i.tile_first_col, 2'b00});
  assign mark_col = TileColBits'(mark_i.ctu_x - job_i.tile_first_col);

  // Job-wide state
  logic [       CountBits-1:0]                     started_q;
  logic [       CountBits-1:0]                     lines_done_q;
  logic [MaxTileBlockCols-1:0]                     line_valid_q;
  logic [                 1:0][MaxTileCtuCols-1:0] marked_q;
  logic [       CountBits-1:0]                     marks_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_done_q <= '0;
      line_valid_q <= '0;
      marked_q <= '0;
      marks_seen_q <= '0;
    end else if (job_start_i) begin
      lines_done_q <= '0;
      line_valid_q <= '0;
      marked_q <= '0;
      marks_seen_q <= '0;
    end else begin
      if (line_done_i) lines_done_q <= lines_done_q + 1'b1;
      if (line_valid_i) line_valid_q[line_col] <= line_i.valid[Lane];
      if (mark_valid_i) begin
        marked_q[mark_i.ctu_y[0]][mark_col] <= mark_i.marked;
        marks_seen_q <= marks_seen_q + 1'b1;
      end
    end
  end

  // Line buffer of the lane
  logic                     line_rd_en;
  logic [ LineAddrBits-1:0] line_rd_addr;
  logic [LineEntryBits-1:0] line_rd_data;

  tme_ram_1r1w #(
      .Depth(MaxTileBlockCols),
      .Width(LineEntryBits)
  ) u_line (
      .clk_i    (clk_i),
      .wr_en_i  (line_valid_i),
      .wr_addr_i(line_col),
      .wr_data_i({line_i.mv_y[Lane][ImvBits-1:0], line_i.mv_x[Lane][ImvBits-1:0]}),
      .rd_en_i  (line_rd_en),
      .rd_addr_i(line_rd_addr),
      .rd_data_o(line_rd_data)
  );

  // Start: wait for the row above, then one unit per cycle
  start_state_e                    start_state_q;
  unit_e                           start_unit_q;
  logic                            active_q;
  logic                            line_wait;
  logic                            start_take;
  logic                            start_fire;
  logic         [  CtuColBits-1:0] ctu_x;
  logic         [  CtuRowBits-1:0] ctu_y;
  logic                            right_exists;
  logic         [ TileColBits-1:0] tile_col_q;
  logic         [     ImvBits-1:0] above_col;
  logic         [LineAddrBits-1:0] above_line;
  logic         [     ImvBits-1:0] block_x;
  logic         [     ImvBits-1:0] block_y;
  logic                            qx;
  logic                            qy;
  logic                            above_ok;
  logic                            temporal_ok;
  logic                            temporal_valid;
  logic                            left_ok_q;
  imv_t         [             2:0] left_q;
  logic                            tracker_clear;

  logic                            pred_valid_q;
  unit_e                           pred_unit_q;
  logic                            pred_above_q;
  logic                            pred_temporal_q;
  logic signed  [  ScaledBits-1:0] pred_product_x_q;
  logic signed  [  ScaledBits-1:0] pred_product_y_q;

  logic                            part_load;
  unit_e                           part_unit;
  logic signed  [     LowBits-1:0] part_low_x_q;
  logic signed  [     LowBits-1:0] part_low_y_q;
  logic signed  [    HighBits-1:0] part_high_x_q;
  logic signed  [    HighBits-1:0] part_high_y_q;

  imv_t         [    NumUnits-1:0] mvp_q;
  logic         [             5:0] qp_q;
  logic         [  LambdaBits-1:0] lambda_q;

  // Unit codes past UnitQ3 read zero rather than past the end of the temporal blocks
  temporal_t    [   UnitCodes-1:0] temporal_padded;

  assign temporal_padded = (UnitCodes * $bits(temporal_t))'(fetch_i.temporal);

  assign ctu_x = fetch_i.token.ctu_x;
  assign ctu_y = fetch_i.token.ctu_y;
  assign right_exists = ctu_x != job_i.tile_last_col;

  // Search of (x, y) waits for the line-buffer writes of (x, y-1) and, inside the tile,
  // (x+1, y-1). CTUs are started and written in the tile scan, one tile row of tile_cols apart.
  always_comb begin
    logic [CountBits-1:0] need;
    need = started_q + (right_exists ? CountBits'(2) : CountBits'(1));
    line_wait = ctu_y != '0 && lines_done_q + CountBits'(job_i.tile_cols) < need;
  end

  assign start_take = start_state_q == StartIdle && start_valid_i && !active_q && !line_wait;
  assign start_ready_o = start_state_q == StartReady;
  assign start_fire = start_ready_o && start_valid_i;
  assign tracker_clear = start_fire;

  // Above column and temporal block of the unit being formed
  always_comb begin
    qx = start_unit_q == UnitQ1 || start_unit_q == UnitQ3;
    qy = start_unit_q == UnitQ2 || start_unit_q == UnitQ3;
    if (start_unit_q == UnitD) begin
      above_col  = ImvBits'({ctu_x, 2'b00}) + (right_exists ? ImvBits'(4) : ImvBits'(3));
      above_line = {tile_col_q, 2'b00} + (right_exists ? LineAddrBits'(4) : LineAddrBits'(3));
      block_x    = ImvBits'({ctu_x, 2'b00}) + ImvBits'(2);
      block_y    = ImvBits'({ctu_y, 2'b00}) + ImvBits'(2);
    end else begin
      above_col  = ImvBits'({ctu_x, 2'b00}) + ImvBits'({qx, 1'b1});
      above_line = {tile_col_q, 2'b00} + LineAddrBits'({qx, 1'b1});
      block_x    = above_col;
      block_y    = ImvBits'({ctu_y, 2'b00}) + ImvBits'({qy, 1'b1});
    end
    temporal_valid = temporal_padded[start_unit_q].valid[Lane];
    above_ok = ctu_y != '0 && above_col < ImvBits'(job_i.block_cols) && line_valid_q[above_line];
    temporal_ok = job_i.temporal && temporal_valid &&
        block_x < ImvBits'(job_i.block_cols) && block_y < ImvBits'(job_i.block_rows);
  end

  assign line_rd_en   = start_state_q == StartUnits;
  assign line_rd_addr = above_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_state_q <= StartIdle;
      start_unit_q <= UnitD;
      active_q <= 1'b0;
      started_q <= '0;
      lambda_qp_o <= '0;
    end else if (job_start_i || abort_i) begin
      start_state_q <= StartIdle;
      start_unit_q <= UnitD;
      active_q <= 1'b0;
      if (job_start_i) started_q <= '0;
    end else begin
      case (start_state_q)
        StartIdle:
        if (start_take) begin
          start_state_q <= StartUnits;
          start_unit_q  <= UnitD;
          lambda_qp_o   <= (fetch_i.qp > MaxQp) ? MaxQp : fetch_i.qp;
        end
        StartUnits: begin
          if (start_unit_q == UnitQ3) start_state_q <= StartLast;
          else start_unit_q <= unit_e'(start_unit_q + 1'b1);
        end
        StartLast: start_state_q <= StartReady;
        StartReady:
        if (start_fire) begin
          start_state_q <= StartIdle;
          active_q <= 1'b1;
          started_q <= started_q + 1'b1;
        end
        default:   start_state_q <= StartIdle;
      endcase
      if (end_ready_o) active_q <= 1'b0;
    end
  end

  // Left predictors come from the trackers, which still hold the left CTU's results
  always_ff @(posedge clk_i) begin
    if (start_take) begin
      left_ok_q <= ctu_x != job_i.tile_first_col &&
          !marked_q[ctu_y[0]][TileColBits'(ctu_x - job_i.tile_first_col - 1'b1)];
      tile_col_q <= TileColBits'(ctu_x - job_i.tile_first_col);
      left_q[0] <= '{x: prior_o[UnitD].x <<< 2, y: prior_o[UnitD].y <<< 2};
      left_q[1] <= '{x: prior_o[UnitQ1].x <<< 2, y: prior_o[UnitQ1].y <<< 2};
      left_q[2] <= '{x: prior_o[UnitQ3].x <<< 2, y: prior_o[UnitQ3].y <<< 2};
      qp_q <= (fetch_i.qp > MaxQp) ? MaxQp : fetch_i.qp;
    end
    if (start_state_q == StartUnits && start_unit_q == UnitQ0) lambda_q <= lambda_i;
  end

  // Partial temporal products, one unit ahead of the unit stage. We split the scale factor into a
  // signed high and an unsigned low byte to keep each multiply inside one cycle.
  assign part_load = start_take || (start_state_q == StartUnits && start_unit_q != UnitQ3);
  assign part_unit = (start_state_q == StartIdle) ? UnitD : unit_e'(start_unit_q + 1'b1);

  always_ff @(posedge clk_i) begin
    if (part_load) begin
      qmv_t mv;
      logic signed [FactorHalfBits:0] factor_low;
      logic signed [FactorHalfBits-1:0] factor_high;
      mv = temporal_padded[part_unit].mv[Lane];
      factor_low = {1'b0, job_i.tscale[Lane][FactorHalfBits-1:0]};
      factor_high = job_i.tscale[Lane][QmvBits-1:FactorHalfBits];
      part_low_x_q  <= mv.x * factor_low;
      part_low_y_q  <= mv.y * factor_low;
      part_high_x_q <= mv.x * factor_high;
      part_high_y_q <= mv.y * factor_high;
    end
  end

  // Unit stage: line-buffer read and temporal products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pred_valid_q <= 1'b0;
    else pred_valid_q <= start_state_q == StartUnits && !abort_i && !job_start_i;
  end

  always_ff @(posedge clk_i) begin
    if (start_state_q == StartUnits) begin
      pred_unit_q <= start_unit_q;
      pred_above_q <= above_ok;
      pred_temporal_q <= temporal_ok;
      pred_product_x_q <= (ScaledBits'(part_high_x_q) <<< FactorHalfBits) +
          ScaledBits'(part_low_x_q);
      pred_product_y_q <= (ScaledBits'(part_high_y_q) <<< FactorHalfBits) +
          ScaledBits'(part_low_y_q);
    end
  end

  // Choice stage: MVP, spatial and temporal predictors of the unit
  always_ff @(posedge clk_i) begin
    if (pred_valid_q) begin
      imv_t left;
      imv_t above;
      imv_t temporal;
      logic left_ok;
      case (pred_unit_q)
        UnitD: left = left_q[0];
        UnitQ0, UnitQ1: left = left_q[1];
        default: left = left_q[2];
      endcase
      left_ok = left_ok_q;
      above = '{x: line_rd_data[ImvBits-1:0], y: line_rd_data[LineEntryBits-1:ImvBits]};
      temporal = '{x: scale_round(pred_product_x_q), y: scale_round(pred_product_y_q)};
      if (!pred_temporal_q) temporal = '0;
      if (left_ok) begin
        mvp_q[pred_unit_q] <= left;
        start_o[pred_unit_q].spatial <= to_integer(left);
      end else if (pred_above_q) begin
        mvp_q[pred_unit_q] <= above;
        start_o[pred_unit_q].spatial <= to_integer(above);
      end else begin
        mvp_q[pred_unit_q] <= temporal;
        start_o[pred_unit_q].spatial <= '0;
      end
      start_o[pred_unit_q].temporal <= to_integer(temporal);
      start_o[pred_unit_q].mvp <= to_integer(left_ok ? left : pred_above_q ? above : temporal);
    end
  end

  always_comb begin
    info_o = '0;
    info_o.qp = qp_q;
    info_o.lambda = lambda_q;
    for (int unit = 0; unit < NumUnits; unit++) begin
      info_o.mvp[unit].x = QmvBits'(mvp_q[unit].x);
      info_o.mvp[unit].y = QmvBits'(mvp_q[unit].y);
    end
  end

  // Costs and trackers
  logic                   track_busy;
  unit_e                  copy_unit_q;
  logic  [ IndexBits-1:0] copy_index_q;
  imv_t                   copy_mv;
  logic  [RawSadBits-1:0] copy_sad;
  logic  [  CostBits-1:0] copy_cost;

  tme_mvp_track #(
      .Cfg(Cfg)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (tracker_clear),
      .lambda_i     (lambda_q),
      .mvp_i        (mvp_q),
      .flush_i      (abort_i || job_start_i),
      .cand_valid_i (pu_valid_i && active_q),
      .cand_tag_i   (pu_tag_i),
      .cand_sad_i   (pu_sad_i),
      .track_valid_o(track_valid_o),
      .track_unit_o (track_unit_o),
      .prior_o      (prior_o),
      .read_unit_i  (copy_unit_q),
      .read_index_i (copy_index_q),
      .read_mv_o    (copy_mv),
      .read_sad_o   (copy_sad),
      .read_cost_o  (copy_cost),
      .busy_o       (track_busy)
  );

  // Result copy into the free half of the result RAM, one PU per cycle
  logic                              copying_q;
  logic                              copy_last;
  logic         [ResultAddrBits-1:0] copy_addr_q;
  logic                              write_en_q;
  logic                              write_last_q;
  logic         [ResultAddrBits-1:0] write_addr_q;
  result_word_t                      write_data_q;
  logic                              write_half_q;
  logic                              read_half_q;
  logic         [               1:0] full_halves_q;
  logic                              copy_start;

  assign copy_start = end_valid_i && active_q && !copying_q && !write_en_q &&
      full_halves_q != 2'd2 && !track_busy;
  assign copy_last = copy_unit_q == UnitQ3 && copy_index_q == IndexBits'(Pus - 1);
  assign end_ready_o = write_en_q && write_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copying_q <= 1'b0;
      copy_unit_q <= UnitD;
      copy_index_q <= '0;
      copy_addr_q <= '0;
      write_en_q <= 1'b0;
      write_last_q <= 1'b0;
      write_addr_q <= '0;
      write_half_q <= 1'b0;
      read_half_q <= 1'b0;
      full_halves_q <= '0;
    end else if (job_start_i || abort_i) begin
      copying_q <= 1'b0;
      write_en_q <= 1'b0;
      write_last_q <= 1'b0;
      if (job_start_i) begin
        write_half_q  <= 1'b0;
        read_half_q   <= 1'b0;
        full_halves_q <= '0;
      end
    end else begin
      write_en_q   <= copying_q;
      write_last_q <= copying_q && copy_last;
      write_addr_q <= copy_addr_q;
      if (copy_start) begin
        copying_q <= 1'b1;
        copy_unit_q <= UnitD;
        copy_index_q <= '0;
        copy_addr_q <= '0;
      end else if (copying_q) begin
        copy_addr_q <= copy_addr_q + 1'b1;
        if (copy_last) begin
          copying_q <= 1'b0;
        end else if ((copy_unit_q == UnitD && copy_index_q == IndexBits'(PusD - 1)) ||
                     copy_index_q == IndexBits'(Pus - 1)) begin
          copy_unit_q  <= unit_e'(copy_unit_q + 1'b1);
          copy_index_q <= '0;
        end else begin
          copy_index_q <= copy_index_q + 1'b1;
        end
      end
      if (end_ready_o) write_half_q <= !write_half_q;
      if (res_release_i) read_half_q <= !read_half_q;
      if (end_ready_o && !res_release_i) full_halves_q <= full_halves_q + 1'b1;
      else if (res_release_i && !end_ready_o) full_halves_q <= full_halves_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copying_q) write_data_q <= '{mv: copy_mv, sad: copy_sad, cost: copy_cost};
  end

  // Result read port of the output stage. Each half of the double buffer is a RAM of its own,
  // so the read address reaches the macros of one half straight from the port, with no adder.
  logic                              result_rd_en;
  logic         [ResultAddrBits-1:0] result_rd_addr;
  result_word_t [               1:0] result_half_data;
  result_word_t                      result_rd_data;
  logic                              result_d_q;
  logic                              result_half_q;

  assign result_rd_en   = full_halves_q != '0;
  assign result_rd_addr = ResultAddrBits'(res_addr_i);

  for (genvar half = 0; half < 2; half++) begin : g_half
    tme_ram_1r1w #(
        .Depth(ResultDepth),
        .Width(ResultBits)
    ) u_results (
        .clk_i    (clk_i),
        .wr_en_i  (write_en_q && write_half_q == 1'(half)),
        .wr_addr_i(write_addr_q),
        .wr_data_i(write_data_q),
        .rd_en_i  (result_rd_en && read_half_q == 1'(half)),
        .rd_addr_i(result_rd_addr),
        .rd_data_o(result_half_data[half])
    );
  end

  assign result_rd_data = result_half_data[result_half_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_d_q <= 1'b0;
      result_half_q <= 1'b0;
    end else begin
      result_d_q <= res_addr_i < PuIndexBits'(PusD);
      result_half_q <= read_half_q;
    end
  end

  always_comb begin
    res_o = '0;
    res_o.mv.x = QmvBits'(result_rd_data.mv.x) <<< 2;
    res_o.mv.y = QmvBits'(result_rd_data.mv.y) <<< 2;
    res_o.sad = SadBits'(result_rd_data.sad) << (result_d_q ? 5 : 3);
    res_o.cost = result_rd_data.cost;
  end

  // Job fields and mark flags used by other units
  logic unused_inputs;
  assign unused_inputs = ^{job_i, mark_i};

  // Checks
  a_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_state_q != StartIdle && !abort_i && !job_start_i |-> start_valid_i)
  else $error("tme_mvp lane %0d: start request dropped while predictors were formed", Lane);

  a_left_mark_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_take && ctu_x != job_i.tile_first_col |-> marks_seen_q >= started_q)
  else $error("tme_mvp lane %0d: left CTU's mark not settled at the start", Lane);

  a_start_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_take |-> ctu_x >= job_i.tile_first_col && ctu_x <= job_i.tile_last_col)
  else $error("tme_mvp lane %0d: CTU (%0d,%0d) outside the tile", Lane, ctu_x, ctu_y);

  a_line_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i |-> line_i.block_col >= {job_i.tile_first_col, 2'b00} &&
        {1'b0, line_i.block_col} < {job_i.tile_last_col, 2'b00} + 10'd4)
  else
    $error(
        "tme_mvp lane %0d: line-buffer write at block column %0d outside the tile",
        Lane,
        line_i.block_col
    );

  a_mark_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_valid_i |-> mark_i.ctu_x >= job_i.tile_first_col && mark_i.ctu_x <= job_i.tile_last_col)
  else $error("tme_mvp lane %0d: mark of CTU column %0d outside the tile", Lane, mark_i.ctu_x);

  a_copy_after_tracking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copying_q |-> !pu_valid_i)
  else $error("tme_mvp lane %0d: candidate arrived during the result copy", Lane);

  a_copy_into_free_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_en_q |-> !(full_halves_q != '0 && write_half_q == read_half_q))
  else $error("tme_mvp lane %0d: result copy into a half that is still read", Lane);

  a_release_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_release_i |-> full_halves_q != '0)
  else $error("tme_mvp lane %0d: release with no result held", Lane);

  a_line_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_rd_en && line_valid_i |-> line_col != line_rd_addr)
  else $error("tme_mvp lane %0d: line-buffer write meets the predictor read", Lane);

endmodule
