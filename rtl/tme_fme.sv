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

    output logic        [Slots-1:0]                          ref_next_en_o,
    output logic signed [Slots-1:0][         13:0]           ref_next_x_o,
    output logic signed [Slots-1:0][         13:0]           ref_next_y_o,
    output logic        [Slots-1:0]                          ref_rd_en_o,
    input  logic        [Slots-1:0]                          ref_rd_gnt_i,
    output logic signed [Slots-1:0][         13:0]           ref_rd_x_o,
    output logic signed [Slots-1:0][         13:0]           ref_rd_y_o,
    input  logic        [Slots-1:0][PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    output logic        [Slots-1:0]                          src_next_en_o,
    output logic        [Slots-1:0][          5:0]           src_next_y_o,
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

    output logic [CtuRowBits-1:0] ctu_y_o,
    output logic                  src_buffer_o,

    output logic idle_o
);

  localparam int unsigned PusLane = Cfg.PusPerLane;
  localparam int unsigned PerBuffer = MaxRegions / Slots;
  localparam int unsigned PatchDepth = 3 * PerBuffer;
  localparam int unsigned PatchAddrBits = $clog2(PatchDepth);
  localparam int unsigned MarkDepth = 8;
  localparam int unsigned LastGroup = Groups - 1;
  localparam int unsigned FlushCycles = 15;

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

  // PU walk, split choice and the table of group words
  logic table_rd_en;
  group_id_t table_rd_id;
  logic [3:0] table_rd_cu;
  cu_entry_t table_rd_data;
  logic table_known;

  tme_fme_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .amp_i    (job_i.amp),
      .keep_i   (refine_q || bi_q),
      .start_i  (accept),
      .valid_i  (copy_valid_q),
      .res_i    (up_res_i),
      .done_i   (copy_done_q),
      .rd_en_i  (table_rd_en),
      .rd_id_i  (table_rd_id),
      .rd_cu_i  (table_rd_cu),
      .rd_data_o(table_rd_data),
      .known_o  (table_known)
  );

  // Group buffers and the issue to the slots
  logic refining;
  logic working;
  logic load_start;
  group_id_t load_id;
  logic [1:0] load_buffer;
  logic [Slots-1:0] load_busy;
  group_ctx_t [2:0] ctx;
  logic [2:0] buffer_loaded;
  group_id_t [2:0] buffer_id;
  logic free_pulse;
  logic [1:0] free_buffer;
  qmv_t [1:0][GroupPus-1:0] best_mv;
  logic [Slots-1:0] slot_read_next;
  logic [Slots-1:0][PatchAddrBits-1:0] slot_addr_next;
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0][5:0] slot_offset;
  logic [Slots-1:0][3:0] slot_mask;
  logic [Slots-1:0] slot_quad;
  tag_t [Slots-1:0] slot_tag;

  assign refining = state_q == FmeRun && refine_q;
  assign working  = state_q == FmeRun && (refine_q || bi_q);

  // Final pass of a 2Nx2N group, which takes its slot cycles ahead of the running step
  logic final_busy;
  logic final_issue;
  logic final_done;
  logic [PatchAddrBits-1:0] final_addr;
  logic [Slots-1:0][5:0] final_offset;
  tag_t [Slots-1:0] final_tag;

  tme_fme_issue #(
      .Cfg        (Cfg),
      .tag_t      (tag_t),
      .cycle_tag_t(cycle_tag_t)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stop_i          (stop),
      .start_i         (accept),
      .refining_i      (refining),
      .working_i       (working),
      .refine_i        (refine_q),
      .table_rd_en_o   (table_rd_en),
      .table_rd_id_o   (table_rd_id),
      .table_rd_cu_o   (table_rd_cu),
      .table_rd_data_i (table_rd_data),
      .table_known_i   (table_known),
      .load_start_o    (load_start),
      .load_id_o       (load_id),
      .load_buffer_o   (load_buffer),
      .load_busy_i     (load_busy),
      .ctx_o           (ctx),
      .loaded_o        (buffer_loaded),
      .buffer_id_o     (buffer_id),
      .free_i          (free_pulse),
      .free_buffer_i   (free_buffer),
      .best_mv_i       (best_mv),
      .final_busy_i    (final_busy),
      .final_issue_i   (final_issue),
      .final_addr_i    (final_addr),
      .final_offset_i  (final_offset),
      .final_tag_i     (final_tag),
      .slot_read_next_o(slot_read_next),
      .slot_addr_next_o(slot_addr_next),
      .slot_valid_o    (slot_valid),
      .slot_offset_o   (slot_offset),
      .slot_mask_o     (slot_mask),
      .slot_quad_o     (slot_quad),
      .slot_tag_o      (slot_tag)
  );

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
  logic [Slots-1:0] next_valid;
  tag_t [Slots-1:0] next_tag;
  slot_tag_t [Slots-1:0] next_slot;
  logic [Slots-1:0] tap_valid;
  logic [Slots-1:0][BlockSide*BlockSide-1:0][PredBits-1:0] tap_pred;
  logic [Slots-1:0][BlockSide*BlockSide-1:0][Bits-1:0] tap_src;
  tag_t [Slots-1:0] tap_tag;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic wr_next_en;
    logic [PatchAddrBits-1:0] wr_next_addr;
    logic [(PatchSide*PatchSide+BlockSide*BlockSide)*Bits-1:0] wr_data;

    tme_fme_load #(
        .Cfg  (Cfg),
        .Lane (Lane),
        .Slot (slot),
        .Depth(PatchDepth)
    ) u_load (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (stop),
        .start_i       (load_start),
        .id_i          (load_id),
        .ctx_i         (ctx[load_buffer]),
        .buffer_i      (load_buffer),
        .ctu_x_i       (tok_q.ctu_x),
        .ctu_y_i       (tok_q.ctu_y),
        .height_i      (job_i.height),
        .phase_i       (phase_q),
        .busy_o        (load_busy[slot]),
        .ref_next_en_o (ref_next_en_o[slot]),
        .ref_next_x_o  (ref_next_x_o[slot]),
        .ref_next_y_o  (ref_next_y_o[slot]),
        .ref_rd_en_o   (ref_rd_en_o[slot]),
        .ref_rd_gnt_i  (ref_rd_gnt_i[slot]),
        .ref_rd_x_o    (ref_rd_x_o[slot]),
        .ref_rd_y_o    (ref_rd_y_o[slot]),
        .ref_rd_data_i (ref_rd_data_i[slot]),
        .src_next_en_o (src_next_en_o[slot]),
        .src_next_y_o  (src_next_y_o[slot]),
        .src_rd_en_o   (src_rd_en_o[slot]),
        .src_rd_gnt_i  (src_rd_gnt_i[slot]),
        .src_rd_x_o    (src_rd_x_o[slot]),
        .src_rd_y_o    (src_rd_y_o[slot]),
        .src_rd_data_i (src_rd_data_i[slot]),
        .wr_next_en_o  (wr_next_en),
        .wr_next_addr_o(wr_next_addr),
        .wr_data_o     (wr_data)
    );

    tme_fme_slot #(
        .Cfg  (Cfg),
        .tag_t(tag_t),
        .Depth(PatchDepth)
    ) u_slot (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .bit10_i       (job_i.bit10),
        .clip_i        (job_i.satd_clip),
        .wr_next_en_i  (wr_next_en),
        .wr_next_addr_i(wr_next_addr),
        .wr_data_i     (wr_data),
        .read_next_i   (slot_read_next[slot]),
        .addr_next_i   (slot_addr_next[slot]),
        .valid_i       (slot_valid[slot]),
        .offset_i      (slot_offset[slot]),
        .mask_i        (slot_mask[slot]),
        .quad_i        (slot_quad[slot]),
        .tag_i         (slot_tag[slot]),
        .next_valid_o  (next_valid[slot]),
        .valid_o       (result_valid[slot]),
        .satd_o        (result_satd[slot]),
        .sad_o         (result_sad[slot]),
        .tag_o         (result_tag[slot]),
        .next_tag_o    (next_tag[slot]),
        .inter_valid_o (tap_valid[slot]),
        .inter_o       (tap_pred[slot]),
        .inter_src_o   (tap_src[slot]),
        .inter_tag_o   (tap_tag[slot])
    );

    always_comb begin
      result_slot[slot] = result_tag[slot].slot;
      result_slot[slot].valid = result_valid[slot] && result_tag[slot].slot.valid;
    end

    always_comb begin
      next_slot[slot] = next_tag[slot].slot;
      next_slot[slot].valid = next_valid[slot] && next_tag[slot].slot.valid;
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
      .next_slot_i (next_slot),
      .satd_i      (result_satd),
      .sad_i       (result_sad),
      .best_mv_o   (best_mv),
      .best_o      (best),
      .step_done_o (step_done),
      .step_set_o  (step_set)
  );

  // Write-out of the winners and the result RAM
  logic [4:0] out_group;
  logic write_free;
  logic [1:0] write_free_buffer;
  group_id_t write_id;
  logic [1:0] write_buffer;
  logic final_start;

  tme_fme_result #(
      .Cfg(Cfg)
  ) u_result (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stop_i       (stop),
      .refining_i   (refining),
      .copy_valid_i (copy_valid_q),
      .copy_done_i  (copy_done_q),
      .copy_index_i (copy_index_q),
      .copy_data_i  (up_res_i),
      .step_done_i  (step_done),
      .step_set_i   (step_set),
      .best_i       (best),
      .ctx_i        (ctx),
      .final_busy_i (final_busy),
      .final_start_i(final_start),
      .out_group_o  (out_group),
      .free_o       (write_free),
      .free_buffer_o(write_free_buffer),
      .done_o       (refine_done),
      .write_bank_i (write_bank_q),
      .read_bank_i  (read_bank_q),
      .read_en_i    (full_banks_q != '0),
      .res_addr_i   (res_addr_i),
      .res_o        (res_o)
  );

  assign write_id = group_id(out_group);
  assign write_buffer = group_buffer(out_group);

  // Final MVs of a 2Nx2N group: its winners with refinement, else four times the integer MVs
  // once its patches are in. The slot offset is the final MV less the patch's integer MV.
  group_id_t final_id;
  logic [1:0] final_buffer;
  group_ctx_t final_ctx;
  qmv_t [GroupPus-1:0] final_mv;
  logic [GroupPus-1:0][5:0] start_offset;
  logic [4:0] final_group_q;
  logic [1:0] final_buffer_q;
  logic final_loaded;

  assign final_loaded = buffer_loaded[group_buffer(
      final_group_q
  )] && buffer_id[group_buffer(
      final_group_q
  )] == group_id(
      final_group_q
  );
  assign final_id = refine_q ? write_id : group_id(final_group_q);
  assign final_buffer = refine_q ? write_buffer : group_buffer(final_group_q);
  assign final_ctx = ctx[final_buffer];
  assign final_start = bi_q && !stop && (refine_q ? step_done && group_final(
      out_group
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
  assign free_buffer = refine_q ? write_free_buffer : final_buffer_q;

  if (Cfg.Bi) begin : g_final
    tme_fme_final #(
        .Cfg  (Cfg),
        .tag_t(tag_t)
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

  assign idle_o = state_q == FmeIdle && load_busy == '0 && !out_valid_o;

  // Unused fields
  logic unused;
  assign unused = ^{
    mark_head, mark_count, result_tag, next_tag, job_i, tap_valid, tap_pred, tap_src, tap_tag,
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

  a_final_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done |-> !final_busy)
  else $error("tme_fme lane %0d: quarter step done while a final pass waits", Lane);

  a_offer_after_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !bi_valid_o)
  else $error("tme_fme lane %0d: CTU offered with beats still to take", Lane);

  // A patch read finds its own group in the buffer, and a loader writes only into the buffer of
  // the group it loads until that group counts as loaded. Together they keep a buffer that was
  // freed early from being refilled under a step or a final pass.
`ifndef SYNTHESIS
  group_id_t final_pass_id_q;
  logic [1:0] final_read_buffer;
  logic [Slots-1:0][1:0] write_buffer_of;

  assign final_read_buffer = 2'(final_addr / PatchAddrBits'(PerBuffer));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) final_pass_id_q <= '0;
    else if (final_start) final_pass_id_q <= final_id;
  end

  a_final_reads_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop) final_issue |->
                   buffer_loaded[final_read_buffer] && buffer_id[final_read_buffer] == final_pass_id_q)
  else $error("tme_fme lane %0d: final pass reads a buffer that another group holds", Lane);

  for (genvar slot = 0; slot < Slots; slot++) begin : g_write_check
    assign write_buffer_of[slot] = 2'(g_slot[slot].wr_next_addr / PatchAddrBits'(PerBuffer));

    a_write_loading :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stop) g_slot[slot].wr_next_en |->
                     write_buffer_of[slot] == load_buffer && !buffer_loaded[load_buffer] &&
                     buffer_id[load_buffer] == load_id)
    else
      $error(
          "tme_fme lane %0d: slot %0d patch written outside the buffer being loaded", Lane, slot
      );
  end
`endif

  // Cover the reads of ctx here and in tme_fme_result, which has three entries behind two bits
  a_buffer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_buffer != 2'd3 && final_buffer != 2'd3 && write_buffer != 2'd3)
  else $error("tme_fme lane %0d: group buffer index past the third buffer", Lane);

  // Covers the read of the MVPs in tme_fme_final, which has five entries behind a three-bit unit
  for (genvar slot = 0; slot < Slots; slot++) begin : g_tap_check
    a_tap_unit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tap_tag[slot].cycle.unit < 3'(NumUnits))
    else $error("tme_fme lane %0d: slot %0d result of an unknown unit", Lane, slot);
  end

endmodule
