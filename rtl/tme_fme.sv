// Quarter-sample refinement of one lane
//
// We take each searched CTU once its mark has arrived, copy the lane's integer results out of
// tme_mvp into our own double-buffered result RAM and note the integer MVs of the PUs to refine.
// The PUs are then refined in 22 fixed groups: a loader per slot fills the patch buffers, and the
// slots run each group's half step, then the next group's half step, then the first group's
// quarter step, so a half-sample winner is always settled before its quarter step starts. The
// winners overwrite the copied results. For a bi-prediction job each 2Nx2N group then runs once
// more at its final MVs and streams its predictions to tme_bi, and the CTU is offered to tme_out
// once the last beat is taken.
module tme_fme
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Lane = 0,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned Bits = Cfg.SampleBits
) (
    input logic clk_i,
    input logic rst_ni,
    input job_t job_i,
    input logic job_start_i,
    input logic abort_i,

    input  logic         tok_valid_i,
    output logic         tok_ready_o,
    input  ctu_token_t   tok_i,
    input  search_info_t info_i,

    input logic  mark_valid_i,
    input mark_t mark_i,

    output logic       [PuIndexBits-1:0] up_addr_o,
    input  pu_result_t                   up_res_i,
    output logic                         up_release_o,

    output logic        [Slots-1:0]                          ref_rd_en_o,
    input  logic        [Slots-1:0]                          ref_rd_gnt_i,
    output logic signed [Slots-1:0][         13:0]           ref_rd_x_o,
    output logic signed [Slots-1:0][         13:0]           ref_rd_y_o,
    input  logic        [Slots-1:0][PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    output logic        [Slots-1:0]                          src_rd_en_o,
    input  logic        [Slots-1:0]                          src_rd_gnt_i,
    output logic        [Slots-1:0][          5:0]           src_rd_x_o,
    output logic        [Slots-1:0][          5:0]           src_rd_y_o,
    input  logic        [Slots-1:0][BlockSide-1:0][Bits-1:0] src_rd_data_i,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output ctu_token_t   out_tok_o,
    output search_info_t out_info_o,

    input  logic       [PuIndexBits-1:0] res_addr_i,
    output pu_result_t                   res_o,
    input  logic                         res_release_i,

    output logic                       bi_valid_o,
    input  logic                       bi_ready_i,
    output bi_block_t [     Slots-1:0] bi_o,
    output logic      [LambdaBits-1:0] bi_lambda_o,

    output logic [5:0] ctu_y_o,
    output logic       src_buffer_o,

    output logic idle_o
);

  localparam int unsigned PusLane = Cfg.PusPerLane;
  localparam int unsigned Shapes = Cfg.Amp ? 13 : 5;
  localparam int unsigned PerBuffer = MaxRegions / Slots;
  localparam int unsigned PatchDepth = 3 * PerBuffer;
  localparam int unsigned PatchAddrBits = $clog2(PatchDepth);
  localparam int unsigned ResultDepth = 2 * PusLane;
  localparam int unsigned ResultAddrBits = $clog2(ResultDepth);
  localparam int unsigned TableDepth = 4 * 128 + 2 * GroupCus;
  localparam int unsigned TableAddrBits = $clog2(TableDepth);
  localparam int unsigned FlagBits = $clog2(PusLane);
  localparam int unsigned MarkDepth = 8;
  localparam int unsigned LastGroup = Groups - 1;
  localparam int unsigned FlushCycles = 15;
  localparam int unsigned BiDepth = 4;

  typedef enum logic [1:0] {
    FmeIdle,
    FmeRun,
    FmeOffer
  } fme_state_e;

  typedef struct packed {
    logic       active;
    logic       predict;
    logic       set;
    logic       quarter_step;
    logic       first_pos;
    logic       last_of_pos;
    logic       last_of_step;
    logic [2:0] unit;
  } cycle_tag_t;

  typedef struct packed {
    logic                   valid;
    logic [3:0]             gp;
    qmv_t                   mv;
    logic [BiEntryBits-1:0] entry;
    logic                   first;
    logic                   last;
  } slot_tag_t;

  typedef struct packed {
    cycle_tag_t cycle;
    slot_tag_t  slot;
  } tag_t;

  // Group number to its place
  function automatic group_id_t group_id(logic [4:0] n);
    group_id_t id;
    id = '{quarter: 3'd4, sub: 3'(n[0])};
    for (int g = 2; g < Groups; g++) begin
      if (n == 5'(g)) id = '{quarter: 3'((g - 2) / 5), sub: 3'((g - 2) % 5)};
    end
    return id;
  endfunction

  function automatic logic [1:0] group_buffer(logic [4:0] n);
    logic [1:0] buffer;
    buffer = '0;
    for (int g = 0; g < Groups; g++) begin
      if (n == 5'(g)) buffer = 2'(g % 3);
    end
    return buffer;
  endfunction

  function automatic logic group_final(logic [4:0] n);
    return !is_split(group_kind(group_id(n)));
  endfunction

  function automatic logic [TableAddrBits-1:0] table_addr(group_id_t id, logic [3:0] cu);
    return TableAddrBits'({id.quarter, id.sub, cu});
  endfunction

  // Job state
  logic in_job_q;
  logic stop;
  fme_state_e state_q;
  ctu_token_t tok_q;
  search_info_t info_q;
  logic refine_q;
  logic bi_q;
  logic accept;
  logic stream_done_q;
  logic taken_all;

  assign stop = abort_i || job_start_i;

  // Results still in the slots after a stop are dropped
  logic [$clog2(FlushCycles+1)-1:0] flush_q;
  logic flushing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= '0;
    else if (stop) flush_q <= ($clog2(FlushCycles + 1))'(FlushCycles);
    else if (flush_q != '0) flush_q <= flush_q - 1'b1;
  end

  assign flushing = stop || flush_q != '0;

  // Marks, flushed between jobs
  logic mark_in_ready;
  logic mark_out_valid;
  logic mark_out_ready;
  mark_t mark_head;
  logic [$clog2(MarkDepth+1)-1:0] mark_count;

  tme_fifo #(
      .T    (mark_t),
      .Depth(MarkDepth)
  ) u_marks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_start_i),
      .in_valid_i (mark_valid_i),
      .in_ready_o (mark_in_ready),
      .in_data_i  (mark_i),
      .out_valid_o(mark_out_valid),
      .out_ready_i(mark_out_ready),
      .out_data_o (mark_head),
      .count_o    (mark_count)
  );

  assign mark_out_ready = accept || (mark_out_valid && !in_job_q);

  // Result banks
  logic write_bank_q;
  logic read_bank_q;
  logic [1:0] full_banks_q;

  // Tokens outside a job are dropped, as tme_out does
  assign tok_ready_o = !in_job_q || (state_q == FmeIdle && mark_out_valid &&
                                     full_banks_q != 2'd2 && !abort_i);
  assign accept = tok_valid_i && tok_ready_o && in_job_q && !job_start_i;

  // Copy of the integer results
  logic [PuIndexBits-1:0] copy_addr_q;
  logic copy_issue;
  logic copy_last_issue;
  logic copy_valid_q;
  logic copy_last_q;
  logic [PuIndexBits-1:0] copy_index_q;
  logic copy_done_q;
  logic refine_done;
  logic refine_done_q;

  assign copy_issue = state_q == FmeRun && copy_addr_q != PuIndexBits'(PusLane);
  assign copy_last_issue = copy_issue && copy_addr_q == PuIndexBits'(PusLane - 1);
  assign up_addr_o = copy_issue ? copy_addr_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      state_q <= FmeIdle;
      tok_q <= '0;
      info_q <= '0;
      refine_q <= 1'b0;
      bi_q <= 1'b0;
      stream_done_q <= 1'b0;
      copy_addr_q <= '0;
      copy_valid_q <= 1'b0;
      copy_last_q <= 1'b0;
      copy_index_q <= '0;
      up_release_o <= 1'b0;
      copy_done_q <= 1'b0;
      refine_done_q <= 1'b0;
      write_bank_q <= 1'b0;
      read_bank_q <= 1'b0;
      full_banks_q <= '0;
      out_valid_o <= 1'b0;
    end else begin
      up_release_o <= 1'b0;
      copy_valid_q <= copy_issue && !stop;
      copy_last_q  <= copy_last_issue && !stop;
      copy_index_q <= copy_addr_q;
      if (job_start_i) begin
        in_job_q <= !abort_i && 32'(job_i.num_refs) > Lane;
        state_q <= FmeIdle;
        write_bank_q <= 1'b0;
        read_bank_q <= 1'b0;
        full_banks_q <= '0;
        out_valid_o <= 1'b0;
      end else if (abort_i) begin
        in_job_q <= 1'b0;
        state_q <= FmeIdle;
        out_valid_o <= 1'b0;
      end else begin
        if (res_release_i) read_bank_q <= !read_bank_q;
        if ((out_valid_o && out_ready_i) && !res_release_i) full_banks_q <= full_banks_q + 1'b1;
        else if (res_release_i && !(out_valid_o && out_ready_i))
          full_banks_q <= full_banks_q - 1'b1;
        case (state_q)
          FmeIdle: begin
            if (accept) begin
              state_q <= FmeRun;
              tok_q <= tok_i;
              info_q <= info_i;
              refine_q <= job_i.refine;
              bi_q <= Cfg.Bi && job_i.bi;
              stream_done_q <= !(Cfg.Bi && job_i.bi);
              copy_addr_q <= '0;
              copy_done_q <= 1'b0;
              refine_done_q <= !job_i.refine;
            end
          end
          FmeRun: begin
            if (copy_issue) copy_addr_q <= copy_addr_q + 1'b1;
            if (copy_last_q) begin
              up_release_o <= 1'b1;
              copy_done_q  <= 1'b1;
            end
            if (refine_done) refine_done_q <= 1'b1;
            if (taken_all) stream_done_q <= 1'b1;
            if (copy_done_q && refine_done_q && stream_done_q) state_q <= FmeOffer;
          end
          FmeOffer: begin
            out_valid_o <= 1'b1;
            if (out_valid_o && out_ready_i) begin
              out_valid_o <= 1'b0;
              write_bank_q <= !write_bank_q;
              state_q <= FmeIdle;
            end
          end
          default: state_q <= FmeIdle;
        endcase
      end
    end
  end

  // Source buffers alternate per CTU in raster order from the job start
  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
      src_buffer_o <= 1'b0;
    end else if (job_start_i) begin
      parity_q <= 1'b0;
    end else if (accept) begin
      parity_q <= !parity_q;
      src_buffer_o <= parity_q;
    end
  end

  assign ctu_y_o = tok_q.ctu_y;
  assign out_tok_o = tok_q;
  assign out_info_o = info_q;

  // Walk of the PU order while copying
  logic [2:0] walk_unit_q;
  logic [1:0] walk_level_q;
  logic [3:0] walk_cu_q;
  logic [3:0] walk_shape_q;
  logic walk_last_shape;
  logic walk_last_cu;
  logic walk_last_level;

  assign walk_last_shape = (walk_level_q == 2'd2) || walk_shape_q == 4'(Shapes - 1);
  assign walk_last_cu = (walk_level_q == 2'd0) || (walk_level_q == 2'd1 && walk_cu_q == 4'd3) ||
      walk_cu_q == 4'd15;
  assign walk_last_level = (walk_unit_q == 3'd0) || walk_level_q == 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_unit_q  <= '0;
      walk_level_q <= '0;
      walk_cu_q    <= '0;
      walk_shape_q <= '0;
    end else if (accept) begin
      walk_unit_q  <= '0;
      walk_level_q <= '0;
      walk_cu_q    <= '0;
      walk_shape_q <= '0;
    end else if (copy_valid_q) begin
      if (!walk_last_shape) begin
        walk_shape_q <= walk_shape_q + 1'b1;
      end else begin
        walk_shape_q <= '0;
        if (!walk_last_cu) begin
          walk_cu_q <= walk_cu_q + 1'b1;
        end else begin
          walk_cu_q <= '0;
          if (!walk_last_level) begin
            walk_level_q <= walk_level_q + 1'b1;
          end else begin
            walk_level_q <= '0;
            walk_unit_q  <= walk_unit_q + 1'b1;
          end
        end
      end
    end
  end

  // Split choice: least summed integer cost, ties to the lower split
  imv_t copy_mv;
  group_id_t walk_id;
  logic [2:0] splits;
  logic [2:0] pair;
  logic [CostBits-1:0] first_cost_q;
  imv_t first_mv_q;
  logic [CostBits:0] least_q;
  cu_entry_t chosen_q;
  cu_entry_t chosen;
  logic [CostBits:0] least;

  assign copy_mv.x = ImvBits'(up_res_i.mv.x >>> 2);
  assign copy_mv.y = ImvBits'(up_res_i.mv.y >>> 2);
  assign walk_id = '{
          quarter: (walk_unit_q == 3'd0) ? 3'd4 : walk_unit_q - 1'b1,
          sub: {walk_level_q, 1'b0}
      };
  assign splits = (Cfg.Amp && job_i.amp) ? 3'd6 : 3'd2;
  assign pair = 3'((walk_shape_q - 4'd1) >> 1);

  logic [CostBits:0] pair_sum;

  assign pair_sum = (CostBits + 1)'(first_cost_q) + (CostBits + 1)'(up_res_i.cost);

  always_comb begin
    chosen = chosen_q;
    least  = least_q;
    if (walk_shape_q != 4'd0 && !walk_shape_q[0] && pair < splits) begin
      if (pair == 3'd0 || pair_sum < least_q) begin
        least  = pair_sum;
        chosen = '{split: pair, mv0: first_mv_q, mv1: copy_mv};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cost_q <= '0;
      first_mv_q <= '0;
      least_q <= '0;
      chosen_q <= '0;
    end else if (copy_valid_q) begin
      if (walk_shape_q[0]) begin
        first_cost_q <= up_res_i.cost;
        first_mv_q   <= copy_mv;
      end
      least_q  <= least;
      chosen_q <= chosen;
    end
  end

  // Table of the integer MVs of the PUs to refine, one word per CU of a group
  logic table_wr_en;
  logic [TableAddrBits-1:0] table_wr_addr;
  cu_entry_t table_wr_data;
  logic table_rd_en;
  logic [TableAddrBits-1:0] table_rd_addr;
  cu_entry_t table_rd_data;

  always_comb begin
    table_wr_en   = 1'b0;
    table_wr_addr = table_addr(walk_id, walk_cu_q);
    table_wr_data = '{split: 3'd0, mv0: copy_mv, mv1: '0};
    if (copy_valid_q && (refine_q || bi_q)) begin
      if (walk_shape_q == 4'd0) begin
        table_wr_en = 1'b1;
      end else if (walk_level_q != 2'd2 && walk_shape_q == 4'(Shapes - 1)) begin
        table_wr_en = 1'b1;
        table_wr_addr =
            table_addr('{quarter: walk_id.quarter, sub: {walk_level_q, 1'b1}}, walk_cu_q);
        table_wr_data = chosen;
      end
    end
  end

  tme_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(cu_entry_t))
  ) u_table (
      .clk_i    (clk_i),
      .wr_en_i  (table_wr_en),
      .wr_addr_i(table_wr_addr),
      .wr_data_i(table_wr_data),
      .rd_en_i  (table_rd_en),
      .rd_addr_i(table_rd_addr),
      .rd_data_o(table_rd_data)
  );

  // Group buffers: fill the context, load the patches, run, write out, predict, free
  logic refining;
  logic working;
  logic [2:0] buffer_free_q;
  logic [2:0] buffer_loaded_q;
  group_ctx_t [2:0] ctx_q;
  group_id_t [2:0] buffer_id_q;

  typedef enum logic [1:0] {
    FillIdle,
    FillRead,
    FillLoad
  } fill_state_e;

  fill_state_e fill_state_q;
  logic [4:0] fill_group_q;
  logic [1:0] fill_buffer;
  group_id_t fill_id;
  logic [4:0] fill_cu_q;
  logic fill_data_q;
  logic [3:0] fill_data_cu_q;
  logic load_start;
  logic [Slots-1:0] load_busy;
  logic free_pulse;
  logic [1:0] free_buffer;

  assign refining = state_q == FmeRun && refine_q;
  assign working  = state_q == FmeRun && (refine_q || bi_q);

  // A group's words are written once the copy has passed its last CU
  logic fill_known;

  always_comb begin
    logic [2:0] unit;
    unit = (fill_id.quarter == 3'd4) ? 3'd0 : fill_id.quarter + 1'b1;
    fill_known = copy_done_q || walk_unit_q > unit ||
        (walk_unit_q == unit && unit != 3'd0 && walk_level_q > fill_id.sub[2:1]);
  end
  assign fill_buffer = group_buffer(fill_group_q);
  assign fill_id = group_id(fill_group_q);
  assign table_rd_en = fill_state_q == FillRead && fill_cu_q < group_cus(group_kind(fill_id));
  assign table_rd_addr = table_addr(fill_id, fill_cu_q[3:0]);
  assign load_start = fill_state_q == FillRead && !table_rd_en && !fill_data_q && load_busy == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FillIdle;
      fill_group_q <= '0;
      fill_cu_q <= '0;
      fill_data_q <= 1'b0;
      fill_data_cu_q <= '0;
      buffer_free_q <= '1;
      buffer_loaded_q <= '0;
      ctx_q <= '0;
      buffer_id_q <= '0;
    end else if (stop || accept) begin
      fill_state_q <= FillIdle;
      fill_group_q <= '0;
      fill_data_q <= 1'b0;
      buffer_free_q <= '1;
      buffer_loaded_q <= '0;
    end else begin
      fill_data_q <= table_rd_en;
      fill_data_cu_q <= fill_cu_q[3:0];
      if (fill_data_q) ctx_q[fill_buffer][fill_data_cu_q] <= table_rd_data;
      if (free_pulse) buffer_free_q[free_buffer] <= 1'b1;
      case (fill_state_q)
        FillIdle: begin
          // Without refinement only the 2Nx2N groups are loaded, for their final pass
          if (working && fill_group_q <= 5'(LastGroup) && !refine_q && !group_final(
                  fill_group_q
              )) begin
            fill_group_q <= fill_group_q + 1'b1;
          end else if (working && fill_group_q <= 5'(LastGroup) && buffer_free_q[fill_buffer] &&
                       fill_known) begin
            fill_state_q <= FillRead;
            fill_cu_q <= '0;
            buffer_free_q[fill_buffer] <= 1'b0;
            buffer_loaded_q[fill_buffer] <= 1'b0;
            buffer_id_q[fill_buffer] <= fill_id;
          end
        end
        FillRead: begin
          if (table_rd_en) fill_cu_q <= fill_cu_q + 1'b1;
          if (load_start) fill_state_q <= FillLoad;
        end
        FillLoad: begin
          if (load_busy == '0) begin
            buffer_loaded_q[fill_buffer] <= 1'b1;
            fill_group_q <= fill_group_q + 1'b1;
            fill_state_q <= FillIdle;
          end
        end
        default: fill_state_q <= FillIdle;
      endcase
    end
  end

  // Final pass of a 2Nx2N group, which takes its slot cycles ahead of the running step
  logic final_busy;
  logic final_issue;
  logic final_done;
  logic [PatchAddrBits-1:0] final_addr;
  logic [Slots-1:0][5:0] final_offset;
  tag_t [Slots-1:0] final_tag;

  // Issue sequence: H0 H1 Q0 H2 Q1 .. H21 Q20 Q21
  typedef enum logic [1:0] {
    IssueIdle,
    IssueStart,
    IssueRun
  } issue_state_e;

  issue_state_e issue_state_q;
  logic [4:0] half_next_q;
  logic [4:0] quarter_next_q;
  logic step_quarter_q;
  logic step_set_q;
  group_id_t step_id_q;
  logic [1:0] step_buffer_q;
  logic [3:0] pos_q;
  logic [6:0] time_q;
  logic [6:0] step_times;
  logic [3:0] step_positions;
  logic next_quarter;
  logic [4:0] next_group;
  logic next_ready;
  logic all_issued;
  qmv_t [GroupPus-1:0] center_q;
  qmv_t [1:0][GroupPus-1:0] best_mv;
  logic step_last;

  assign all_issued = half_next_q > 5'(LastGroup) && quarter_next_q > 5'(LastGroup);
  assign next_quarter = (step_quarter_q || half_next_q == 5'd1) ? half_next_q > 5'(LastGroup) :
      1'b1;
  assign next_group = next_quarter ? quarter_next_q : half_next_q;
  // A quarter step waits until the final pass before it is issued, so the final MVs of a group
  // are never overtaken by the next winners
  assign next_ready = next_quarter ? !final_busy : (buffer_loaded_q[group_buffer(
      next_group
  )] && buffer_id_q[group_buffer(
      next_group
  )] == group_id(
      next_group
  ));
  assign step_times = group_regions(Cfg, group_kind(step_id_q)) >> $clog2(Slots);
  assign step_positions = step_quarter_q ? 4'(QuarterPositions) : 4'(HalfPositions);
  assign step_last = pos_q == step_positions - 1'b1 && time_q == step_times - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssueIdle;
      half_next_q <= '0;
      quarter_next_q <= '0;
      step_quarter_q <= 1'b1;
      step_set_q <= 1'b0;
      step_id_q <= '0;
      step_buffer_q <= '0;
      pos_q <= '0;
      time_q <= '0;
      center_q <= '0;
    end else if (stop || !refining) begin
      issue_state_q <= IssueIdle;
      half_next_q <= '0;
      quarter_next_q <= '0;
      step_quarter_q <= 1'b1;
    end else begin
      case (issue_state_q)
        IssueIdle: begin
          if (!all_issued && next_ready) begin
            issue_state_q <= IssueStart;
            step_quarter_q <= next_quarter;
            step_set_q <= next_group[0];
            step_id_q <= group_id(next_group);
            step_buffer_q <= group_buffer(next_group);
            if (next_quarter) quarter_next_q <= quarter_next_q + 1'b1;
            else half_next_q <= half_next_q + 1'b1;
          end
        end
        IssueStart: begin
          issue_state_q <= IssueRun;
          center_q <= best_mv[step_set_q];
          pos_q <= '0;
          time_q <= '0;
        end
        IssueRun: begin
          if (!final_issue) begin
            if (time_q == step_times - 1'b1) begin
              time_q <= '0;
              pos_q  <= pos_q + 1'b1;
            end else begin
              time_q <= time_q + 1'b1;
            end
            if (step_last) issue_state_q <= IssueIdle;
          end
        end
        default: issue_state_q <= IssueIdle;
      endcase
    end
  end

  // Regions of this cycle, one per slot
  logic issue_active;
  group_ctx_t step_ctx;
  logic [5:0] step_offset;

  assign issue_active = issue_state_q == IssueRun && !final_issue;
  assign step_ctx = ctx_q[step_buffer_q];
  assign step_offset = position_step(step_quarter_q, pos_q);

  region_t [Slots-1:0] issue_region;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      issue_region[slot] = region_of(Cfg, step_id_q, 7'(32'(time_q) * Slots + slot), step_ctx);
    end
  end

  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][PatchAddrBits-1:0] slot_addr_q;
  logic [Slots-1:0][5:0] slot_offset_q;
  logic [Slots-1:0][3:0] slot_mask_q;
  logic [Slots-1:0] slot_quad_q;
  tag_t [Slots-1:0] slot_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_tag_q   <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        imv_t mv;
        logic signed [QmvBits-1:0] base_x;
        logic signed [QmvBits-1:0] base_y;
        logic signed [QmvBits-1:0] off_x;
        logic signed [QmvBits-1:0] off_y;
        mv = issue_region[slot].pu ? step_ctx[issue_region[slot].cu].mv1 : step_ctx[issue_region[slot].cu].mv0;
        base_x = QmvBits'(mv.x) <<< 2;
        base_y = QmvBits'(mv.y) <<< 2;
        off_x = QmvBits'($signed(step_offset[2:0]));
        off_y = QmvBits'($signed(step_offset[5:3]));
        if (step_quarter_q) begin
          off_x += center_q[issue_region[slot].gp].x - base_x;
          off_y += center_q[issue_region[slot].gp].y - base_y;
        end
        slot_valid_q[slot] <= (final_issue || (issue_active && issue_region[slot].valid)) && !stop;
        if (final_issue) begin
          slot_addr_q[slot] <= final_addr;
          slot_offset_q[slot] <= final_offset[slot];
          slot_mask_q[slot] <= '1;
          slot_quad_q[slot] <= 1'b0;
          slot_tag_q[slot] <= final_tag[slot];
        end else begin
          slot_addr_q[slot] <= PatchAddrBits'(32'(step_buffer_q) * PerBuffer + 32'(time_q));
          slot_offset_q[slot] <= {off_y[2:0], off_x[2:0]};
          slot_mask_q[slot] <= issue_region[slot].mask;
          slot_quad_q[slot] <= issue_region[slot].quad;
          slot_tag_q[slot].slot <= '{
              valid: issue_region[slot].valid,
              gp: issue_region[slot].gp,
              mv: '{x: base_x + off_x, y: base_y + off_y},
              entry: '0,
              first: 1'b0,
              last: 1'b0
          };
          slot_tag_q[slot].cycle <= '{
              active: issue_active && !stop,
              predict: 1'b0,
              set: step_set_q,
              quarter_step: step_quarter_q,
              first_pos: !step_quarter_q && pos_q == 4'd0,
              last_of_pos: time_q == step_times - 1'b1,
              last_of_step: step_last,
              unit: (step_id_q.quarter == 3'd4) ? 3'd0 : step_id_q.quarter + 1'b1
          };
        end
      end
    end
  end

  // Bank phase of the loaders. Every lane counts from reset on the same clock, so the loaders of
  // both lanes own different source banks in every cycle.
  logic [2:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else phase_q <= phase_q + 1'b1;
  end

  // Slots and their loaders
  logic [Slots-1:0] result_valid;
  logic [Slots-1:0][19:0] result_satd;
  logic [Slots-1:0][17:0] result_sad;
  tag_t [Slots-1:0] result_tag;
  slot_tag_t [Slots-1:0] result_slot;
  logic [Slots-1:0] tap_valid;
  logic [Slots-1:0][BlockSide*BlockSide-1:0][PredBits-1:0] tap_pred;
  logic [Slots-1:0][BlockSide*BlockSide-1:0][Bits-1:0] tap_src;
  tag_t [Slots-1:0] tap_tag;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic wr_en;
    logic [PatchAddrBits-1:0] wr_addr;
    logic [(PatchSide*PatchSide+BlockSide*BlockSide)*Bits-1:0] wr_data;

    tme_fme_load #(
        .Cfg  (Cfg),
        .Lane (Lane),
        .Slot (slot),
        .Depth(PatchDepth)
    ) u_load (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (stop),
        .start_i      (load_start),
        .id_i         (fill_id),
        .ctx_i        (ctx_q[fill_buffer]),
        .buffer_i     (fill_buffer),
        .ctu_x_i      (tok_q.ctu_x),
        .ctu_y_i      (tok_q.ctu_y),
        .height_i     (job_i.height),
        .phase_i      (phase_q),
        .busy_o       (load_busy[slot]),
        .ref_rd_en_o  (ref_rd_en_o[slot]),
        .ref_rd_gnt_i (ref_rd_gnt_i[slot]),
        .ref_rd_x_o   (ref_rd_x_o[slot]),
        .ref_rd_y_o   (ref_rd_y_o[slot]),
        .ref_rd_data_i(ref_rd_data_i[slot]),
        .src_rd_en_o  (src_rd_en_o[slot]),
        .src_rd_gnt_i (src_rd_gnt_i[slot]),
        .src_rd_x_o   (src_rd_x_o[slot]),
        .src_rd_y_o   (src_rd_y_o[slot]),
        .src_rd_data_i(src_rd_data_i[slot]),
        .wr_en_o      (wr_en),
        .wr_addr_o    (wr_addr),
        .wr_data_o    (wr_data)
    );

    tme_fme_slot #(
        .Cfg  (Cfg),
        .tag_t(tag_t),
        .Depth(PatchDepth)
    ) u_slot (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bit10_i      (job_i.bit10),
        .clip_i       (job_i.satd_clip),
        .wr_en_i      (wr_en),
        .wr_addr_i    (wr_addr),
        .wr_data_i    (wr_data),
        .valid_i      (slot_valid_q[slot]),
        .addr_i       (slot_addr_q[slot]),
        .offset_i     (slot_offset_q[slot]),
        .mask_i       (slot_mask_q[slot]),
        .quad_i       (slot_quad_q[slot]),
        .tag_i        (slot_tag_q[slot]),
        .valid_o      (result_valid[slot]),
        .satd_o       (result_satd[slot]),
        .sad_o        (result_sad[slot]),
        .tag_o        (result_tag[slot]),
        .inter_valid_o(tap_valid[slot]),
        .inter_o      (tap_pred[slot]),
        .inter_src_o  (tap_src[slot]),
        .inter_tag_o  (tap_tag[slot])
    );

    always_comb begin
      result_slot[slot] = result_tag[slot].slot;
      result_slot[slot].valid = result_valid[slot] && result_tag[slot].slot.valid;
    end
  end

  // Sums, costs and winners
  pu_result_t [1:0][GroupPus-1:0] best;
  logic step_done;
  logic step_set;

  tme_fme_track #(
      .Cfg        (Cfg),
      .cycle_tag_t(cycle_tag_t),
      .slot_tag_t (slot_tag_t)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flushing),
      .bit10_i     (job_i.bit10),
      .metric_sad_i(job_i.metric_sad),
      .range_x_i   (job_i.range_x),
      .range_y_i   (job_i.range_y),
      .lambda_i    (info_q.lambda),
      .mvp_i       (info_q.mvp),
      .valid_i     (result_tag[0].cycle.active),
      .cycle_i     (result_tag[0].cycle),
      .slot_i      (result_slot),
      .satd_i      (result_satd),
      .sad_i       (result_sad),
      .best_mv_o   (best_mv),
      .best_o      (best),
      .step_done_o (step_done),
      .step_set_o  (step_set)
  );

  // Write-out of each group after its quarter step
  logic [4:0] out_group_q;
  logic writing_q;
  logic [4:0] write_gp_q;
  pu_result_t [GroupPus-1:0] write_best_q;
  group_id_t write_id;
  logic [1:0] write_buffer;
  logic refined_wr_en;
  logic [PuIndexBits-1:0] refined_index;

  assign write_id = group_id(out_group_q);
  assign write_buffer = group_buffer(out_group_q);

  always_comb begin
    logic [3:0] cu;
    logic pu;
    if (is_split(group_kind(write_id))) begin
      cu = {1'b0, write_gp_q[3:1]};
      pu = write_gp_q[0];
    end else begin
      cu = write_gp_q[3:0];
      pu = 1'b0;
    end
    refined_index = lane_index(Cfg, write_id, cu, pu, ctx_q[write_buffer][cu].split);
  end

  // A group's buffer is freed after its last winner is written and its final pass is issued
  logic write_last;
  logic free_wait_q;
  logic write_free;

  assign refined_wr_en = writing_q;
  assign write_last = writing_q && write_gp_q == group_pus(group_kind(write_id)) - 1'b1;
  assign write_free = (write_last || free_wait_q) && !final_busy;
  assign refine_done = write_free && out_group_q == 5'(LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_group_q <= '0;
      writing_q <= 1'b0;
      write_gp_q <= '0;
      write_best_q <= '0;
      free_wait_q <= 1'b0;
    end else if (stop || !refining) begin
      out_group_q <= '0;
      writing_q   <= 1'b0;
      free_wait_q <= 1'b0;
    end else begin
      if (step_done) begin
        writing_q <= 1'b1;
        write_gp_q <= '0;
        write_best_q <= best[step_set];
      end else if (writing_q) begin
        write_gp_q <= write_gp_q + 1'b1;
        if (write_last) writing_q <= 1'b0;
      end
      if (write_last && final_busy) free_wait_q <= 1'b1;
      if (write_free) begin
        free_wait_q <= 1'b0;
        out_group_q <= out_group_q + 1'b1;
      end
    end
  end

  // Final MVs of a 2Nx2N group: its winners with refinement, else four times the integer MVs
  // once its patches are in. The slot offset is the final MV less the patch's integer MV.
  logic final_start;
  group_id_t final_id;
  logic [1:0] final_buffer;
  group_ctx_t final_ctx;
  qmv_t [GroupPus-1:0] final_mv;
  logic [GroupPus-1:0][5:0] start_offset;
  logic [4:0] final_group_q;
  logic [1:0] final_buffer_q;
  logic final_loaded;

  assign final_loaded = buffer_loaded_q[group_buffer(
      final_group_q
  )] && buffer_id_q[group_buffer(
      final_group_q
  )] == group_id(
      final_group_q
  );
  assign final_id = refine_q ? write_id : group_id(final_group_q);
  assign final_buffer = refine_q ? write_buffer : group_buffer(final_group_q);
  assign final_ctx = ctx_q[final_buffer];
  assign final_start = bi_q && !stop && (refine_q ? step_done && group_final(
      out_group_q
  ) : working && !final_busy && final_group_q <= 5'(LastGroup) && final_loaded);

  always_comb begin
    for (int gp = 0; gp < GroupPus; gp++) begin
      imv_t base;
      base = final_ctx[gp].mv0;
      if (refine_q) begin
        final_mv[gp] = best_mv[step_set][gp];
      end else begin
        final_mv[gp].x = QmvBits'(base.x) <<< 2;
        final_mv[gp].y = QmvBits'(base.y) <<< 2;
      end
      start_offset[gp] = {
        final_mv[gp].y[2:0] - {base.y[0], 2'b00}, final_mv[gp].x[2:0] - {base.x[0], 2'b00}
      };
    end
  end

  // Without refinement the 2Nx2N groups take their final pass in order, and the pass frees
  // the group's buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_group_q  <= '0;
      final_buffer_q <= '0;
    end else if (stop || accept) begin
      final_group_q <= '0;
    end else if (final_start && !refine_q) begin
      final_group_q  <= final_group_q + (group_final(final_group_q + 1'b1) ? 5'd1 : 5'd2);
      final_buffer_q <= final_buffer;
    end
  end

  assign free_pulse  = refine_q ? write_free : final_done;
  assign free_buffer = refine_q ? write_buffer : final_buffer_q;

  if (Cfg.Bi) begin : g_final
    tme_fme_final #(
        .Cfg  (Cfg),
        .tag_t(tag_t),
        .Depth(BiDepth)
    ) u_final (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (stop),
        .flush_i       (flushing),
        .start_i       (final_start),
        .start_id_i    (final_id),
        .start_buffer_i(final_buffer),
        .start_mv_i    (final_mv),
        .start_offset_i(start_offset),
        .busy_o        (final_busy),
        .done_o        (final_done),
        .issue_o       (final_issue),
        .issue_addr_o  (final_addr),
        .issue_offset_o(final_offset),
        .issue_tag_o   (final_tag),
        .tap_valid_i   (tap_valid[0]),
        .tap_tag_i     (tap_tag),
        .tap_pred_i    (tap_pred),
        .tap_src_i     (tap_src),
        .mvp_i         (info_q.mvp),
        .bi_valid_o    (bi_valid_o),
        .bi_ready_i    (bi_ready_i),
        .bi_o          (bi_o),
        .taken_all_o   (taken_all),
        .ctu_start_i   (accept)
    );
  end else begin : g_no_final
    assign final_busy = 1'b0;
    assign final_done = 1'b0;
    assign final_issue = 1'b0;
    assign final_addr = '0;
    assign final_offset = '0;
    assign final_tag = '0;
    assign bi_valid_o = 1'b0;
    assign bi_o = '0;
    assign taken_all = 1'b0;

    logic unused_final;
    assign unused_final = ^{final_id, start_offset, final_mv};
  end

  assign bi_lambda_o = info_q.lambda;

  // Result RAM: copied results, then the refined ones over them
  logic [ResultAddrBits-1:0] result_wr_addr;
  logic [ResultAddrBits-1:0] result_rd_addr;

  // The copy and the refined winners land in separate RAMs, so both can write in one cycle. A
  // flag per PU and bank picks the refined word on the read.
  logic [1:0][PusLane-1:0] refined_flag_q;
  logic read_refined_q;
  pu_result_t copied_word;
  pu_result_t refined_word;

  assign result_wr_addr = ResultAddrBits'(32'(copy_index_q) + (write_bank_q ? PusLane : 0));
  assign result_rd_addr = ResultAddrBits'(32'(res_addr_i) + (read_bank_q ? PusLane : 0));

  tme_ram_1r1w #(
      .Depth(ResultDepth),
      .Width($bits(pu_result_t))
  ) u_copied (
      .clk_i    (clk_i),
      .wr_en_i  (copy_valid_q),
      .wr_addr_i(result_wr_addr),
      .wr_data_i(up_res_i),
      .rd_en_i  (full_banks_q != '0),
      .rd_addr_i(result_rd_addr),
      .rd_data_o(copied_word)
  );

  // We register the refined write, because the index decode and word select would otherwise
  // share a cycle with the fan-out to every macro of the RAM. The CTU is offered at least two
  // cycles after the last write, so the word has landed before tme_out reads it.
  logic refined_wr_en_q;
  logic [ResultAddrBits-1:0] refined_wr_addr_q;
  pu_result_t refined_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refined_wr_en_q <= 1'b0;
    end else begin
      refined_wr_en_q <= refined_wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refined_wr_en) begin
      refined_wr_addr_q <= ResultAddrBits'(32'(refined_index) + (write_bank_q ? PusLane : 0));
      refined_wr_data_q <= write_best_q[write_gp_q[3:0]];
    end
  end

  tme_ram_1r1w #(
      .Depth(ResultDepth),
      .Width($bits(pu_result_t))
  ) u_refined (
      .clk_i    (clk_i),
      .wr_en_i  (refined_wr_en_q),
      .wr_addr_i(refined_wr_addr_q),
      .wr_data_i(refined_wr_data_q),
      .rd_en_i  (full_banks_q != '0),
      .rd_addr_i(result_rd_addr),
      .rd_data_o(refined_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refined_flag_q <= '0;
      read_refined_q <= 1'b0;
    end else begin
      read_refined_q <= refined_flag_q[read_bank_q][FlagBits'(res_addr_i)];
      if (accept) refined_flag_q[write_bank_q] <= '0;
      if (refined_wr_en) refined_flag_q[write_bank_q][FlagBits'(refined_index)] <= 1'b1;
    end
  end

  assign res_o  = read_refined_q ? refined_word : copied_word;

  assign idle_o = state_q == FmeIdle && load_busy == '0 && !out_valid_o;

  // Unused fields
  logic unused;
  assign unused = ^{
    mark_head, mark_count, result_tag, job_i, issue_region, tap_valid, tap_pred, tap_src, tap_tag,
    bi_ready_i
  };

  // Assertions
  a_mark_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_i |-> mark_in_ready)
  else $error("tme_fme lane %0d: mark lost, queue full", Lane);

  a_mark_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> mark_head.ctu_x == tok_i.ctu_x && mark_head.ctu_y == tok_i.ctu_y)
  else $error("tme_fme lane %0d: mark of another CTU", Lane);

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_release_i |-> full_banks_q != '0)
  else $error("tme_fme lane %0d: release with no result held", Lane);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_tok_o
  ))
  else $error("tme_fme lane %0d: offered CTU withdrawn", Lane);

  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done |-> !writing_q && !free_wait_q)
  else $error("tme_fme lane %0d: write-out overrun", Lane);

  a_final_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done |-> !final_busy)
  else $error("tme_fme lane %0d: quarter step done while a final pass waits", Lane);

  a_offer_after_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !bi_valid_o)
  else $error("tme_fme lane %0d: CTU offered with beats still to take", Lane);

endmodule
