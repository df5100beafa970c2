// One block slot: patch buffer, interpolation and SATD of one region a cycle
module tme_fme_slot
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter type tag_t = logic,
    parameter int unsigned Depth = 48,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned PatchBits = (PatchSide * PatchSide + BlockSide * BlockSide) * Bits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bit10_i,
    input logic [ClipBits-1:0] clip_i,

    // Patch writes from the loader, enable and address a cycle ahead of the data
    input logic                 wr_next_en_i,
    input logic [ AddrBits-1:0] wr_next_addr_i,
    input logic [PatchBits-1:0] wr_data_i,

    // Issue, with the patch read presented a cycle ahead
    input logic                read_next_i,
    input logic [AddrBits-1:0] addr_next_i,
    input logic                valid_i,
    input logic [         5:0] offset_i,
    input logic [         3:0] mask_i,
    input logic                quad_i,
    input tag_t                tag_i,

    output logic        next_valid_o,
    output logic        valid_o,
    output logic [19:0] satd_o,
    output logic [17:0] sad_o,
    output tag_t        tag_o,
    output tag_t        next_tag_o,

    // Intermediate samples of the final pass, with their source and tag
    output logic                                         inter_valid_o,
    output logic [BlockSide*BlockSide-1:0][PredBits-1:0] inter_o,
    output logic [BlockSide*BlockSide-1:0][    Bits-1:0] inter_src_o,
    output tag_t                                         inter_tag_o
);

  localparam int unsigned Latency = 10;
  localparam int unsigned FilterLatency = 5;
  localparam int unsigned InterLatency = 5;

  typedef logic [PatchSide-1:0][PatchSide-1:0][Bits-1:0] patch_t;
  typedef logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] block_t;

  logic [PatchBits-1:0] rd_data;

  tme_fme_patches #(
      .PerBuffer(Depth / 3),
      .Width    (PatchBits)
  ) u_patches (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_next_en_i  (wr_next_en_i),
      .wr_next_addr_i(wr_next_addr_i),
      .wr_data_i     (wr_data_i),
      .rd_next_en_i  (read_next_i),
      .rd_next_addr_i(addr_next_i),
      .rd_data_o     (rd_data)
  );

  // Side data waits for the patch read
  logic         valid_q;
  logic   [5:0] offset_q;
  logic   [3:0] mask_q;
  logic         quad_q;
  patch_t       patch;
  block_t       source;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      offset_q <= offset_i;
      mask_q   <= mask_i;
      quad_q   <= quad_i;
    end
  end

  assign patch  = rd_data[PatchSide*PatchSide*Bits-1:0];
  assign source = rd_data[PatchBits-1-:BlockSide*BlockSide*Bits];

  // Source and mask follow the filter
  block_t [FilterLatency-1:0] source_q;
  logic [FilterLatency-1:0][3:0] mask_d_q;
  logic [FilterLatency-1:0] quad_d_q;

  always_ff @(posedge clk_i) begin
    source_q <= {source_q[FilterLatency-2:0], source};
    mask_d_q <= {mask_d_q[FilterLatency-2:0], mask_q};
    quad_d_q <= {quad_d_q[FilterLatency-2:0], quad_q};
  end

  logic   interp_valid;
  block_t pred;

  // A window starts one sample later in an axis whose offset is not negative.
  //
  // The small build lays out the interpolator and the SATD as blocks of their own, which the
  // layout finds by module name in a netlist without parameters. So there they are not given Cfg
  // and take their defaults, which are the small build's.
  if (Cfg == TmeCfgSmall) begin : g_block
    tme_fme_interp u_interp (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .bit10_i (bit10_i),
        .valid_i (valid_q),
        .patch_i (patch),
        .start_x_i(!offset_q[2]),
        .start_y_i(!offset_q[5]),
        .frac_x_i(offset_q[1:0]),
        .frac_y_i(offset_q[4:3]),
        .valid_o (interp_valid),
        .pred_o  (pred),
        .inter_valid_o(inter_valid_o),
        .inter_o(inter_o)
    );

    tme_fme_satd u_satd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .bit10_i     (bit10_i),
        .clip_i      (clip_i),
        .valid_i     (interp_valid),
        .src_i       (source_q[FilterLatency-1]),
        .pred_i      (pred),
        .mask_i      (mask_d_q[FilterLatency-1]),
        .quad_i      (quad_d_q[FilterLatency-1]),
        .next_valid_o(next_valid_o),
        .valid_o     (valid_o),
        .satd_o      (satd_o),
        .sad_o       (sad_o)
    );
  end else begin : g_cfg
    tme_fme_interp #(
        .Cfg(Cfg)
    ) u_interp (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .bit10_i (bit10_i),
        .valid_i (valid_q),
        .patch_i (patch),
        .start_x_i(!offset_q[2]),
        .start_y_i(!offset_q[5]),
        .frac_x_i(offset_q[1:0]),
        .frac_y_i(offset_q[4:3]),
        .valid_o (interp_valid),
        .pred_o  (pred),
        .inter_valid_o(inter_valid_o),
        .inter_o(inter_o)
    );

    tme_fme_satd #(
        .Cfg(Cfg)
    ) u_satd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .bit10_i     (bit10_i),
        .clip_i      (clip_i),
        .valid_i     (interp_valid),
        .src_i       (source_q[FilterLatency-1]),
        .pred_i      (pred),
        .mask_i      (mask_d_q[FilterLatency-1]),
        .quad_i      (quad_d_q[FilterLatency-1]),
        .next_valid_o(next_valid_o),
        .valid_o     (valid_o),
        .satd_o      (satd_o),
        .sad_o       (sad_o)
    );
  end

  assign inter_src_o = source_q[InterLatency-2];

  // Tag
  tag_t [Latency-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[Latency-2:0], tag_i};
    end
  end

  assign tag_o = tag_q[Latency-1];
  assign next_tag_o = tag_q[Latency-2];
  assign inter_tag_o = tag_q[InterLatency-1];

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {wr_next_en_i, read_next_i, valid_i}
  ))
  else $error("tme_fme_slot: unknown write enable, read enable or valid");

  a_write_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_next_en_i |-> wr_next_addr_i < AddrBits'(Depth))
  else $error("tme_fme_slot: patch write past the buffer depth");

  a_read_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_next_i |-> addr_next_i < AddrBits'(Depth))
  else $error("tme_fme_slot: patch read past the buffer depth");

  a_read_ahead_of_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_next_i |=> valid_i)
  else $error("tme_fme_slot: patch read presented without the issue that follows it");

  a_issue_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $past(read_next_i))
  else $error("tme_fme_slot: issue without its patch read");

  a_result_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o)
  else $error("tme_fme_slot: region result missing %0d cycles after its issue", Latency);

  a_result_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Latency))
  else $error("tme_fme_slot: region result without an issue");

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown({satd_o, sad_o}))
  else $error("tme_fme_slot: unknown SATD or SAD");

endmodule
