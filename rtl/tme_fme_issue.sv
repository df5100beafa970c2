// Group buffers and the issue of regions to the slots
//
// A group takes a free buffer once the copy has written its words, reads them into the buffer's
// context and has the loaders fill its patches. The issue then runs each group's half step and,
// one group later, its quarter step, position by position with the regions dealt to the slots in
// order. A cycle of a final pass replaces the cycle of the running step, which resumes after it.
module tme_fme_issue
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type tag_t = logic,
    parameter type cycle_tag_t = logic,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned PerBuffer = MaxRegions / Slots,
    localparam int unsigned PatchAddrBits = $clog2(3 * PerBuffer)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,
    input logic start_i,
    input logic refining_i,
    input logic working_i,
    input logic refine_i,

    // Table of the group words
    output logic            table_rd_en_o,
    output group_id_t       table_rd_id_o,
    output logic      [3:0] table_rd_cu_o,
    input  cu_entry_t       table_rd_data_i,
    input  logic            table_known_i,

    // Loaders and buffers
    output logic                   load_start_o,
    output group_id_t              load_id_o,
    output logic       [      1:0] load_buffer_o,
    input  logic       [Slots-1:0] load_busy_i,
    output group_ctx_t [      2:0] ctx_o,
    output logic       [      2:0] loaded_o,
    output group_id_t  [      2:0] buffer_id_o,
    input  logic                   free_i,
    input  logic       [      1:0] free_buffer_i,

    // Half-sample winners and the final pass
    input qmv_t [1:0][GroupPus-1:0] best_mv_i,
    input logic final_busy_i,
    input logic final_issue_i,
    input logic [PatchAddrBits-1:0] final_addr_i,
    input logic [Slots-1:0][5:0] final_offset_i,
    input tag_t [Slots-1:0] final_tag_i,

    // Slots, with the patch reads a cycle ahead of the rest
    output logic [Slots-1:0]                    slot_read_next_o,
    output logic [Slots-1:0][PatchAddrBits-1:0] slot_addr_next_o,
    output logic [Slots-1:0]                    slot_valid_o,
    output logic [Slots-1:0][              5:0] slot_offset_o,
    output logic [Slots-1:0][              3:0] slot_mask_o,
    output logic [Slots-1:0]                    slot_quad_o,
    output tag_t [Slots-1:0]                    slot_tag_o
);

  localparam int unsigned LastGroup = Groups - 1;

  // Group buffers: fill the context, load the patches, run, write out, predict, free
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
  assign fill_buffer = group_buffer(fill_group_q);
  assign fill_id = group_id(fill_group_q);
  assign table_rd_en_o = fill_state_q == FillRead && fill_cu_q < group_cus(group_kind(fill_id));
  assign table_rd_id_o = fill_id;
  assign table_rd_cu_o = fill_cu_q[3:0];
  assign load_start_o = fill_state_q == FillRead && !table_rd_en_o && !fill_data_q &&
      load_busy_i == '0;
  assign load_id_o = fill_id;
  assign load_buffer_o = fill_buffer;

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
    end else if (stop_i || start_i) begin
      fill_state_q <= FillIdle;
      fill_group_q <= '0;
      fill_data_q <= 1'b0;
      buffer_free_q <= '1;
      buffer_loaded_q <= '0;
    end else begin
      fill_data_q <= table_rd_en_o;
      fill_data_cu_q <= fill_cu_q[3:0];
      if (fill_data_q) ctx_q[fill_buffer][fill_data_cu_q] <= table_rd_data_i;
      if (free_i) buffer_free_q[free_buffer_i] <= 1'b1;
      case (fill_state_q)
        FillIdle: begin
          // Without refinement only the 2Nx2N groups are loaded, for their final pass
          if (working_i && fill_group_q <= 5'(LastGroup) && !refine_i && !group_final(
                  fill_group_q
              )) begin
            fill_group_q <= fill_group_q + 1'b1;
          end else if (working_i && fill_group_q <= 5'(LastGroup) && buffer_free_q[fill_buffer] &&
                       table_known_i) begin
            fill_state_q <= FillRead;
            fill_cu_q <= '0;
            buffer_free_q[fill_buffer] <= 1'b0;
            buffer_loaded_q[fill_buffer] <= 1'b0;
            buffer_id_q[fill_buffer] <= fill_id;
          end
        end
        FillRead: begin
          if (table_rd_en_o) fill_cu_q <= fill_cu_q + 1'b1;
          if (load_start_o) fill_state_q <= FillLoad;
        end
        FillLoad: begin
          if (load_busy_i == '0) begin
            buffer_loaded_q[fill_buffer] <= 1'b1;
            fill_group_q <= fill_group_q + 1'b1;
            fill_state_q <= FillIdle;
          end
        end
        default: fill_state_q <= FillIdle;
      endcase
    end
  end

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
  qmv_t [1:0][GroupPus-1:0] center_q;
  group_ctx_t step_split_q;
  logic step_last;

  assign all_issued = half_next_q > 5'(LastGroup) && quarter_next_q > 5'(LastGroup);
  assign next_quarter = (step_quarter_q || half_next_q == 5'd1) ? half_next_q > 5'(LastGroup) :
      1'b1;
  assign next_group = next_quarter ? quarter_next_q : half_next_q;
  // A quarter step waits until the final pass before it is issued, so the final MVs of a group
  // are never overtaken by the next winners
  assign next_ready = next_quarter ? !final_busy_i : (buffer_loaded_q[group_buffer(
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
      step_split_q <= '0;
    end else if (stop_i || !refining_i) begin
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
          if (step_quarter_q) center_q[step_set_q] <= best_mv_i[step_set_q];
          // The region lookup takes the splits from its own copy, with no buffer select
          for (int cu = 0; cu < GroupCus; cu++) begin
            step_split_q[cu] <= '{split: ctx_q[step_buffer_q][cu].split, mv1: '0, mv0: '0};
          end
          pos_q  <= '0;
          time_q <= '0;
        end
        IssueRun: begin
          if (!final_issue_i) begin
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

  // Regions of this cycle, one per slot, worked out over two registered stages before their MVs
  // and offsets are formed
  typedef struct packed {
    group_id_t  id;
    logic [1:0] buffer;
    logic [6:0] time_index;
    logic [5:0] offset;
    cycle_tag_t cycle;
  } stage_t;

  logic issue_active;
  group_ctx_t step_ctx;
  region_part_t [Slots-1:0] issue_part;
  logic part_valid_q;
  stage_t part_q;
  region_part_t [Slots-1:0] part_region_q;
  logic stage_valid_q;
  stage_t stage_q;
  region_t [Slots-1:0] stage_region_q;

  assign issue_active = issue_state_q == IssueRun && !final_issue_i;
  assign step_ctx = step_split_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      issue_part[slot] = region_start(Cfg, step_id_q, 7'(32'(time_q) * Slots + slot), step_ctx);
    end
  end

  // The stages hold while a final-pass cycle takes the slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_q <= '0;
      part_region_q <= '0;
      stage_valid_q <= 1'b0;
      stage_q <= '0;
      stage_region_q <= '0;
    end else if (stop_i) begin
      part_valid_q  <= 1'b0;
      stage_valid_q <= 1'b0;
    end else if (!final_issue_i) begin
      part_valid_q <= issue_active;
      part_region_q <= issue_part;
      part_q <= '{
          id: step_id_q,
          buffer: step_buffer_q,
          time_index: time_q,
          offset: position_step(step_quarter_q, pos_q),
          cycle: '{
              active: 1'b1,
              predict: 1'b0,
              set: step_set_q,
              quarter_step: step_quarter_q,
              first_pos: !step_quarter_q && pos_q == 4'd0,
              last_of_pos: time_q == step_times - 1'b1,
              last_of_step: step_last,
              unit: (step_id_q.quarter == 3'd4) ? 3'd0 : step_id_q.quarter + 1'b1
          }
      };
      stage_valid_q <= part_valid_q;
      stage_q <= part_q;
      for (int slot = 0; slot < Slots; slot++) begin
        stage_region_q[slot] <= region_finish(part_q.id, part_region_q[slot]);
      end
    end
  end

  // Slot inputs: the final pass first, else the staged regions at their positions
  group_ctx_t stage_ctx;
  logic [Slots-1:0] slot_issue;

  assign stage_ctx = ctx_q[stage_q.buffer];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_issue[slot] = (final_issue_i || (stage_valid_q && stage_region_q[slot].valid)) && !stop_i;
      slot_addr_next_o[slot] = final_issue_i ? final_addr_i :
          PatchAddrBits'(32'(stage_q.buffer) * PerBuffer + 32'(stage_q.time_index));
    end
  end

  assign slot_read_next_o = slot_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_o <= '0;
      slot_tag_o   <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        imv_t mv;
        logic signed [QmvBits-1:0] base_x;
        logic signed [QmvBits-1:0] base_y;
        logic signed [QmvBits-1:0] off_x;
        logic signed [QmvBits-1:0] off_y;
        mv = stage_region_q[slot].pu ? stage_ctx[stage_region_q[slot].cu].mv1 : stage_ctx[stage_region_q[slot].cu].mv0;
        base_x = QmvBits'(mv.x) <<< 2;
        base_y = QmvBits'(mv.y) <<< 2;
        off_x = QmvBits'($signed(stage_q.offset[2:0]));
        off_y = QmvBits'($signed(stage_q.offset[5:3]));
        if (stage_q.cycle.quarter_step) begin
          off_x += center_q[stage_q.cycle.set][stage_region_q[slot].gp].x - base_x;
          off_y += center_q[stage_q.cycle.set][stage_region_q[slot].gp].y - base_y;
        end
        slot_valid_o[slot] <= slot_issue[slot];
        if (final_issue_i) begin
          slot_offset_o[slot] <= final_offset_i[slot];
          slot_mask_o[slot] <= '1;
          slot_quad_o[slot] <= 1'b0;
          slot_tag_o[slot] <= final_tag_i[slot];
        end else begin
          slot_offset_o[slot] <= {off_y[2:0], off_x[2:0]};
          slot_mask_o[slot] <= stage_region_q[slot].mask;
          slot_quad_o[slot] <= stage_region_q[slot].quad;
          slot_tag_o[slot].slot <= '{
              valid: stage_region_q[slot].valid,
              gp: stage_region_q[slot].gp,
              mv: '{x: base_x + off_x, y: base_y + off_y},
              entry: '0,
              first: 1'b0,
              last: 1'b0
          };
          slot_tag_o[slot].cycle <= stage_q.cycle;
          slot_tag_o[slot].cycle.active <= stage_valid_q && !stop_i;
        end
      end
    end
  end

  assign ctx_o = ctx_q;
  assign loaded_o = buffer_loaded_q;
  assign buffer_id_o = buffer_id_q;

  logic unused;
  assign unused = ^{stage_region_q, stage_q.id};

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {stop_i, start_i, refining_i, working_i, free_i, final_busy_i, final_issue_i, load_busy_i}
  ))
  else $error("tme_fme_issue: unknown control input");

  // Cover the reads of ctx_q and the buffer flags, which have three entries behind two bits
  a_buffers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_buffer != 2'd3 && step_buffer_q != 2'd3 && stage_q.buffer != 2'd3)
  else $error("tme_fme_issue: group buffer index past the third buffer");

  a_free_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> free_buffer_i != 2'd3)
  else $error("tme_fme_issue: free of a buffer past the third");

  a_free_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_i && !stop_i && !start_i |-> !buffer_free_q[free_buffer_i])
  else $error("tme_fme_issue: free of a buffer that holds no group");

  // FillLoad ends on the first idle cycle of the loaders, so they must be busy right after a start
  a_load_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_start_o && !stop_i && !start_i |=> load_busy_i != '0 || stop_i || start_i)
  else $error("tme_fme_issue: loaders idle in the cycle after a load start");

  a_step_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_state_q == IssueRun |-> buffer_loaded_q[step_buffer_q] &&
                   buffer_id_q[step_buffer_q] == step_id_q)
  else $error("tme_fme_issue: step runs on a buffer that does not hold its group");

  // A step reads only the buffer that its group holds. With the free at the end of a quarter
  // step, this is what keeps a refilled buffer away from a step still in the slots.
  a_step_reads_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop_i)
                   slot_read_next_o != '0 && !final_issue_i |-> buffer_loaded_q[stage_q.buffer] &&
                   buffer_id_q[stage_q.buffer] == stage_q.id)
  else $error("tme_fme_issue: step reads a buffer that another group holds");

  a_final_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_issue_i |-> final_busy_i)
  else $error("tme_fme_issue: final-pass cycle outside a final pass");

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_check
    a_slot_addr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_read_next_o[slot] |->
                     slot_addr_next_o[slot] < PatchAddrBits'(3 * PerBuffer))
    else $error("tme_fme_issue: slot %0d reads past the patch buffers", slot);

    a_slot_addr_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_read_next_o[slot] |-> !$isunknown(
        slot_addr_next_o[slot]
    ))
    else $error("tme_fme_issue: slot %0d read with an unknown address", slot);

    a_slot_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid_o[slot] |-> !$isunknown(
        slot_offset_o[slot]
    ))
    else $error("tme_fme_issue: slot %0d issued with an unknown offset", slot);
  end

endmodule
