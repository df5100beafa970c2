// Job validation, two pipeline stages from a captured job and program to its reject reason
module tme_regs_check
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  job_t           job_i,
    input  logic     [1:0] metric_i,
    input  program_t       program_i,
    output logic           valid_o,
    output reject_e        reason_o
);

  localparam logic [WidthBits-1:0] MaxW = WidthBits'(MaxWidth);
  localparam logic [WidthBits-1:0] MaxWholeW = WidthBits'(MaxTileWidth);
  localparam logic [HeightBits-1:0] MaxH = HeightBits'(MaxHeight);
  localparam logic [CtuColCountBits-1:0] MaxTileCols = CtuColCountBits'(MaxTileCtuCols);
  localparam logic [8:0] BuildRangeX = 9'(Cfg.RangeX);
  localparam logic [8:0] BuildRangeY = 9'(Cfg.RangeY);
  localparam logic [1:0] BuildLanes = 2'(Cfg.Lanes);
  localparam int unsigned AlignBits = 6;

  localparam int unsigned LastReason = 32'(RejTileWide);

  // Reasons in code order, bit 0 unused
  logic [LastReason:0] fail_q;
  logic [StepsPerProgram-1:0] step_bad_q;
  logic [StepsPerProgram-1:0] step_last_q;
  logic stage1_q;
  logic [LastReason:0] fail;
  logic [StepsPerProgram-1:0] step_bad;
  logic [StepsPerProgram-1:0] step_last;
  logic [1:0] ref_used;
  logic [WidthBits:0] row_bytes;
  logic [BlockColCountBits+3:0] field_row_bytes;
  logic whole_tile;
  logic [8:0] tile_end;
  logic [AxiAddrBits-1:0] align_or;
  logic stride_short;

  // Stage 1: job checks
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      ref_used[l] = (l < Cfg.Lanes) && (32'(job_i.num_refs) > l);
    end
    row_bytes = job_i.bit10 ? {job_i.width, 1'b0} : {1'b0, job_i.width};
    field_row_bytes = {job_i.block_cols, 4'b0};

    align_or = job_i.src_base | job_i.src_stride | job_i.qp_base | job_i.qp_stride |
        job_i.fout_base | job_i.fout_stride;
    for (int l = 0; l < 2; l++) begin
      if (ref_used[l]) align_or |= job_i.ref_base[l] | job_i.ref_stride[l];
    end
    if (job_i.temporal) align_or |= job_i.fin_base | job_i.fin_stride;

    stride_short = (job_i.src_stride < 32'(row_bytes)) ||
        (job_i.qp_stride < 32'(job_i.ctu_cols)) || (job_i.fout_stride < 32'(field_row_bytes));
    for (int l = 0; l < 2; l++) begin
      if (ref_used[l] && job_i.ref_stride[l] < 32'(row_bytes)) stride_short = 1'b1;
    end
    if (job_i.temporal && job_i.fin_stride < 32'(field_row_bytes)) stride_short = 1'b1;

    // A picture wider than a tile needs a tile
    whole_tile = job_i.tile_first_col == '0 && job_i.tile_col_count == '0;
    tile_end = 9'(job_i.tile_first_col) + 9'(job_i.tile_col_count);

    fail = '0;
    fail[RejSize] = (job_i.width == '0) || (job_i.height == '0) || (job_i.width[2:0] != '0) ||
        (job_i.height[2:0] != '0) || (job_i.width > MaxW) || (job_i.height > MaxH) ||
        (whole_tile && job_i.width > MaxWholeW);
    fail[RejDepth] = job_i.bit10 && (Cfg.SampleBits == 8);
    fail[RejAlign] = align_or[AlignBits-1:0] != '0;
    fail[RejStride] = stride_short;
    fail[RejRefs] = (job_i.num_refs == '0) || (job_i.num_refs > BuildLanes);
    fail[RejRange] = (job_i.range_x == '0) || ({1'b0, job_i.range_x} > BuildRangeX) ||
        (job_i.range_y == '0) || ({1'b0, job_i.range_y} > BuildRangeY);
    fail[RejBudget] = job_i.budget == '0;
    fail[RejFeature] = (job_i.amp && !Cfg.Amp) || (job_i.bi && !Cfg.Bi) ||
        (job_i.bi && job_i.num_refs < 2'd2);
    fail[RejMetric] = metric_i > MetricSad;
    fail[RejTileEmpty] = {1'b0, job_i.tile_first_col} >= job_i.ctu_cols;
    fail[RejTilePast] = job_i.tile_col_count != '0 && tile_end > 9'(job_i.ctu_cols);
    fail[RejTileWide] = job_i.tile_cols > MaxTileCols;
  end

  // Fields that validation does not look at
  logic unused_fields;

  always_comb begin
    unused_fields = ^{job_i.tag, job_i.program_index, job_i.refine, job_i.tscale, job_i.ctu_rows,
                      job_i.block_rows, job_i.metric_sad, job_i.satd_clip, job_i.tile_last_col,
                      job_i.tile_ctus};
    for (int s = 0; s < StepsPerProgram; s++) begin
      unused_fields ^= ^{program_i[s].off_x, program_i[s].off_y, program_i[s].reserved_rate,
                         program_i[s].reserved_lo, program_i[s].reserved_hi};
    end
  end

  // Stage 1: step words
  always_comb begin
    for (int s = 0; s < StepsPerProgram; s++) begin
      step_last[s] = program_i[s].last;
      step_bad[s] = (program_i[s].src > SrcPrior) || (s == 0 && program_i[s].src == SrcPrior) ||
          (program_i[s].rate != 2'd1 && program_i[s].rate != 2'd2) ||
          ({1'b0, program_i[s].half_w} > BuildRangeX) ||
          ({1'b0, program_i[s].half_h} > BuildRangeY) ||
          (program_i[s].corner > program_i[s].half_w) ||
          (program_i[s].corner > program_i[s].half_h);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
      fail_q <= '0;
      step_bad_q <= '0;
      step_last_q <= '0;
    end else begin
      stage1_q <= valid_i;
      if (valid_i) begin
        fail_q <= fail;
        step_bad_q <= step_bad;
        step_last_q <= step_last;
      end
    end
  end

  // Stage 2: program rule and first failing code
  logic [LastReason:0] fail_all;
  logic program_bad;
  logic seen_last;
  reject_e reason;

  always_comb begin
    program_bad = 1'b0;
    seen_last   = 1'b0;
    for (int s = 0; s < StepsPerProgram; s++) begin
      if (!seen_last && step_bad_q[s]) program_bad = 1'b1;
      if (step_last_q[s]) seen_last = 1'b1;
    end
    if (!seen_last) program_bad = 1'b1;

    fail_all = fail_q;
    fail_all[RejProgram] = program_bad;

    reason = RejNone;
    for (int code = LastReason; code >= 1; code--) begin
      if (fail_all[code]) reason = reject_e'(code);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      reason_o <= RejNone;
    end else begin
      valid_o <= stage1_q;
      if (stage1_q) reason_o <= reason;
    end
  end

  // Assertions
  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> !valid_i)
  else $error("tme_regs_check: back-to-back jobs");

endmodule
