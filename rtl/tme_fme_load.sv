// Patch loader of one slot: reference and source blocks of the slot's regions
module tme_fme_load
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Slot = 0,
    parameter int unsigned Depth = 48,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned PerBuffer = MaxRegions / Slots,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned PatchBits = (PatchSide * PatchSide + BlockSide * BlockSide) * Bits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic             start_i,
    input  group_id_t        id_i,
    input  group_ctx_t       ctx_i,
    input  logic       [1:0] buffer_i,
    input  logic       [5:0] ctu_x_i,
    input  logic       [5:0] ctu_y_i,
    output logic             busy_o,

    output logic                                  ref_rd_en_o,
    input  logic                                  ref_rd_gnt_i,
    output logic signed [         13:0]           ref_rd_x_o,
    output logic signed [         13:0]           ref_rd_y_o,
    input  logic        [PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    output logic                                  src_rd_en_o,
    input  logic                                  src_rd_gnt_i,
    output logic        [          5:0]           src_rd_x_o,
    output logic        [          5:0]           src_rd_y_o,
    input  logic        [BlockSide-1:0][Bits-1:0] src_rd_data_i,

    output logic                 wr_en_o,
    output logic [ AddrBits-1:0] wr_addr_o,
    output logic [PatchBits-1:0] wr_data_o
);

  typedef enum logic [1:0] {
    LoadIdle,
    LoadDescribe,
    LoadRead
  } load_state_e;

  load_state_e state_q;
  group_id_t id_q;
  group_ctx_t ctx_q;
  logic [6:0] region_q;
  logic [AddrBits-1:0] base_q;
  logic [AddrBits-1:0] index_q;
  logic [4:0] row_q;
  logic [3:0] src_row_q;
  logic ref_go;
  logic src_go;
  logic complete;
  region_t desc_q;
  imv_t mv_q;
  logic [6:0] regions;
  logic [6:0] next_region;
  region_t desc;

  // The next region is described during the last row of the current one. A region that the
  // chosen split leaves idle takes its 16 cycles without reads, which keeps the cycles of a CTU
  // the same whatever the split.
  assign regions = group_regions(Cfg, group_kind(id_q));
  assign next_region = (state_q == LoadDescribe) ? region_q : region_q + 7'(Slots);
  assign desc = region_of(Cfg, id_q, next_region, ctx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      id_q <= '0;
      ctx_q <= '0;
      region_q <= '0;
      base_q <= '0;
      index_q <= '0;
      row_q <= '0;
      src_row_q <= '0;
      desc_q <= '0;
      mv_q <= '0;
    end else if (clear_i) begin
      state_q <= LoadIdle;
    end else begin
      case (state_q)
        LoadIdle: begin
          if (start_i) begin
            state_q <= LoadDescribe;
            id_q <= id_i;
            ctx_q <= ctx_i;
            region_q <= 7'(Slot);
            base_q <= AddrBits'(32'(buffer_i) * PerBuffer);
            index_q <= '0;
          end
        end
        LoadDescribe: begin
          desc_q <= desc;
          mv_q <= desc.pu ? ctx_q[desc.cu].mv1 : ctx_q[desc.cu].mv0;
          row_q <= '0;
          src_row_q <= '0;
          if (region_q >= regions) state_q <= LoadIdle;
          else state_q <= LoadRead;
        end
        LoadRead: begin
          if (ref_go || !desc_q.valid) row_q <= row_q + 1'b1;
          if (src_go) src_row_q <= src_row_q + 1'b1;
          if (complete) begin
            desc_q <= desc;
            mv_q <= desc.pu ? ctx_q[desc.cu].mv1 : ctx_q[desc.cu].mv0;
            row_q <= '0;
            src_row_q <= '0;
            region_q <= next_region;
            index_q <= index_q + 1'b1;
            if (next_region >= regions) state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // Reads, one reference row and one source row a cycle when granted. A region is complete in
  // the cycle of its last grant, and an idle region after its 16 cycles.
  logic reading;

  assign reading = state_q == LoadRead && desc_q.valid;
  assign ref_rd_en_o = reading && row_q != 5'(PatchSide);
  assign src_rd_en_o = reading && src_row_q != 4'(BlockSide);
  assign ref_go = ref_rd_en_o && ref_rd_gnt_i;
  assign src_go = src_rd_en_o && src_rd_gnt_i;
  assign complete = state_q == LoadRead && (desc_q.valid ?
      (row_q == 5'(PatchSide) || (row_q == 5'(PatchSide - 1) && ref_go)) &&
      (src_row_q == 4'(BlockSide) || (src_row_q == 4'(BlockSide - 1) && src_go)) :
      row_q == 5'(PatchSide - 1));
  assign ref_rd_x_o = 14'(signed'({1'b0, ctu_x_i, 6'd0})) + 14'(signed'({1'b0, desc_q.x})) +
      14'(mv_q.x) - 14'sd4;
  assign ref_rd_y_o = 14'(signed'({1'b0, ctu_y_i, 6'd0})) + 14'(signed'({1'b0, desc_q.y})) +
      14'(mv_q.y) - 14'sd4 + 14'(row_q);
  assign src_rd_x_o = desc_q.x;
  assign src_rd_y_o = desc_q.y + 6'(src_row_q[2:0]);

  // Rows land a cycle after their grant, and the patch is written once its last row is in
  logic ref_valid_q;
  logic src_valid_q;
  logic last_q;
  logic [3:0] land_row_q;
  logic [2:0] land_src_row_q;
  logic [AddrBits-1:0] land_index_q;
  logic [PatchSide-1:0][PatchSide-1:0][Bits-1:0] patch_q;
  logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
      src_valid_q <= 1'b0;
      last_q <= 1'b0;
      wr_en_o <= 1'b0;
    end else begin
      ref_valid_q <= ref_go && !clear_i;
      src_valid_q <= src_go && !clear_i;
      last_q <= complete && desc_q.valid && !clear_i;
      wr_en_o <= last_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_go) land_row_q <= row_q[3:0];
    if (src_go) land_src_row_q <= src_row_q[2:0];
    if (complete) land_index_q <= base_q + index_q;
    if (ref_valid_q) patch_q[land_row_q] <= ref_rd_data_i;
    if (src_valid_q) source_q[land_src_row_q] <= src_rd_data_i;
    if (last_q) wr_addr_o <= land_index_q;
  end

  assign wr_data_o = {source_q, patch_q};
  assign busy_o = state_q != LoadIdle || ref_valid_q || src_valid_q || wr_en_o || last_q;

  logic unused;
  assign unused = ^{desc_q.gp, desc_q.cu, desc_q.pu, desc_q.mask, desc_q.quad};

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == LoadIdle)
  else $error("tme_fme_load: start while loading");

endmodule
