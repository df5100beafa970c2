// Reference window of one lane: the strip requests, the full-precision ring they land in and the
// read ports of refinement
module tme_win_lane
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       job_start_i,
    input logic                       stop_i,
    input logic                       enable_i,
    input logic [      WidthBits-1:0] width_i,
    input logic [     HeightBits-1:0] height_i,
    input logic                       bit10_i,
    input logic [CtuColCountBits-1:0] ctu_cols_i,
    input logic [CtuRowCountBits-1:0] ctu_rows_i,
    input logic [     CtuColBits-1:0] tile_first_i,
    input logic [     CtuColBits-1:0] tile_last_i,
    input logic [    AxiAddrBits-1:0] base_i,
    input logic [    AxiAddrBits-1:0] stride_i,

    output logic    req_valid_o,
    input  logic    req_ready_i,
    output rd_req_t req_o,
    output logic    strips_done_o,

    input  logic                      beat_valid_i,
    input  rd_beat_t                  beat_i,
    output logic                      beat_h_o,
    output logic     [           2:0] beat_h_slot_o,
    output logic     [CtuColBits-1:0] beat_strip_o,
    output logic     [CtuRowBits-1:0] beat_ctu_y_o,

    input logic                  search_done_i,
    input logic                  window_done_i,
    input logic [CtuColBits-1:0] done_ctu_x_i,
    input logic [CtuRowBits-1:0] done_ctu_y_i,
    input logic [CtuColBits-1:0] window_ctu_x_i,
    input logic [CtuRowBits-1:0] window_ctu_y_i,

    input  logic [CtuColBits-1:0] search_ctu_x_i,
    input  logic [CtuRowBits-1:0] search_ctu_y_i,
    output logic                  search_landed_o,
    output logic                  search_err_o,
    input  logic [CtuColBits-1:0] refine_ctu_x_i,
    input  logic [CtuRowBits-1:0] refine_ctu_y_i,
    output logic                  refine_landed_o,
    output logic                  refine_err_o,
    input  logic                  refining_i,

    input  logic        [Cfg.FmeRate/64-1:0]                           next_en_i,
    input  logic signed [Cfg.FmeRate/64-1:0][13:0]                     next_x_i,
    input  logic signed [Cfg.FmeRate/64-1:0][13:0]                     next_y_i,
    input  logic        [Cfg.FmeRate/64-1:0]                           ref_en_i,
    input  logic signed [Cfg.FmeRate/64-1:0][13:0]                     ref_x_i,
    input  logic signed [Cfg.FmeRate/64-1:0][13:0]                     ref_y_i,
    input  logic        [    CtuRowBits-1:0]                           ref_ctu_y_i,
    output logic        [Cfg.FmeRate/64-1:0]                           ref_gnt_o,
    output logic        [Cfg.FmeRate/64-1:0][15:0][Cfg.SampleBits-1:0] ref_data_o
);

  localparam int unsigned FmeSlots = Cfg.FmeRate / 64;
  localparam int unsigned SlotBits = $clog2(Cfg.FullSlots);
  localparam int unsigned RowBits = $clog2(full_rows(Cfg));
  localparam int unsigned BankRowBits = $clog2((full_rows(Cfg) + FmeSlots - 1) / FmeSlots);

  logic alloc_ready;
  logic alloc;
  logic alloc_h;
  logic [CtuColBits-1:0] alloc_strip;
  logic [CtuRowBits-1:0] alloc_ctu_y;
  logic [SlotBits-1:0] alloc_slot;
  logic [$clog2(Cfg.HSlots)-1:0] h_slot;
  logic [Cfg.FullSlots-1:0] slot_ready;
  logic [Cfg.FullSlots-1:0][CtuColBits-1:0] slot_strip;
  logic [Cfg.FullSlots-1:0][CtuRowBits-1:0] slot_ctu_y;
  logic [Cfg.FullSlots-1:0][FmeSlots-1:0] ram_en;
  logic [Cfg.FullSlots-1:0][FmeSlots-1:0][BankRowBits-1:0] ram_row;
  logic [Cfg.FullSlots-1:0][FmeSlots-1:0][StripCols-1:0][Cfg.SampleBits-1:0] ram_data;
  logic landed;
  logic err;
  logic refine_ok;
  logic refine_bad;

  tme_win_strips #(
      .Cfg(Cfg)
  ) u_strips (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (job_start_i),
      .stop_i       (stop_i),
      .enable_i     (enable_i),
      .width_i      (width_i),
      .height_i     (height_i),
      .bit10_i      (bit10_i),
      .ctu_cols_i   (ctu_cols_i),
      .ctu_rows_i   (ctu_rows_i),
      .tile_first_i (tile_first_i),
      .tile_last_i  (tile_last_i),
      .base_i       (base_i),
      .stride_i     (stride_i),
      .alloc_ready_i(alloc_ready),
      .alloc_o      (alloc),
      .alloc_h_o    (alloc_h),
      .alloc_strip_o(alloc_strip),
      .alloc_ctu_y_o(alloc_ctu_y),
      .alloc_slot_i (alloc_slot),
      .req_valid_o  (req_valid_o),
      .req_ready_i  (req_ready_i),
      .req_o        (req_o),
      .done_o       (strips_done_o)
  );

  tme_win_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .width_i        (width_i),
      .bit10_i        (bit10_i),
      .ctu_cols_i     (ctu_cols_i),
      .tile_first_i   (tile_first_i),
      .tile_last_i    (tile_last_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc),
      .alloc_h_i      (alloc_h),
      .alloc_strip_i  (alloc_strip),
      .alloc_ctu_y_i  (alloc_ctu_y),
      .alloc_slot_o   (alloc_slot),
      .search_done_i  (search_done_i),
      .window_done_i  (window_done_i),
      .done_ctu_x_i   (done_ctu_x_i),
      .done_ctu_y_i   (done_ctu_y_i),
      .window_ctu_x_i (window_ctu_x_i),
      .window_ctu_y_i (window_ctu_y_i),
      .beat_valid_i   (beat_valid_i),
      .beat_slot_i    (beat_i.tag[SlotBits-1:0]),
      .beat_row_i     (beat_i.tag[SlotBits+:RowBits]),
      .beat_last_row_i(beat_i.tag[SlotBits+RowBits]),
      .beat_index_i   (beat_i.beat[1:0]),
      .beat_end_i     (beat_i.last),
      .beat_err_i     (beat_i.err),
      .beat_data_i    (beat_i.data),
      .beat_h_o       (beat_h_o),
      .beat_h_slot_o  (h_slot),
      .beat_strip_o   (beat_strip_o),
      .beat_ctu_y_o   (beat_ctu_y_o),
      .search_ctu_x_i (search_ctu_x_i),
      .search_ctu_y_i (search_ctu_y_i),
      .search_landed_o(landed),
      .search_err_o   (err),
      .refine_ctu_x_i (refine_ctu_x_i),
      .refine_ctu_y_i (refine_ctu_y_i),
      .refine_landed_o(refine_ok),
      .refine_err_o   (refine_bad),
      .refining_i     (refining_i),
      .slot_ready_o   (slot_ready),
      .slot_strip_o   (slot_strip),
      .slot_ctu_y_o   (slot_ctu_y),
      .rd_en_i        (ram_en),
      .rd_row_i       (ram_row),
      .rd_data_o      (ram_data)
  );

  tme_win_read #(
      .Cfg       (Cfg),
      .Requesters(FmeSlots)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .width_i     (width_i),
      .height_i    (height_i),
      .ctu_y_i     (ref_ctu_y_i),
      .slot_ready_i(slot_ready),
      .slot_strip_i(slot_strip),
      .slot_ctu_y_i(slot_ctu_y),
      .ram_en_o    (ram_en),
      .ram_row_o   (ram_row),
      .ram_data_i  (ram_data),
      .next_en_i   (next_en_i),
      .next_x_i    (next_x_i),
      .next_y_i    (next_y_i),
      .en_i        (ref_en_i),
      .x_i         (ref_x_i),
      .y_i         (ref_y_i),
      .gnt_o       (ref_gnt_o),
      .data_o      (ref_data_o)
  );

  // A disabled lane counts as landed and never as in error
  always_comb begin
    beat_h_slot_o = '0;
    beat_h_slot_o[$bits(h_slot)-1:0] = h_slot;
  end

  assign search_landed_o = landed || !enable_i;
  assign search_err_o = err && enable_i;
  assign refine_landed_o = refine_ok || !enable_i;
  assign refine_err_o = refine_bad && enable_i;

  // Beat fields not used here
  logic unused_beat;
  assign unused_beat = ^{beat_i.beat[4:2], beat_i.tag};

  // Checks
  // The loaders own different banks in every cycle and read only landed strips, so every read of
  // theirs is granted. A grant that no read takes then only follows a stop, which ends a region
  // after its next read was presented.
  a_read_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_en_i & ~ref_gnt_o) == '0)
  else $error("tme_win_lane: refinement read %b refused (%b granted)", ref_en_i, ref_gnt_o);

  a_grant_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_gnt_o & ~ref_en_i) != '0 |-> $past(
      stop_i || job_start_i
  ))
  else $error("tme_win_lane: refinement grant %b without a read (%b read)", ref_gnt_o, ref_en_i);

  a_idle_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
                   !enable_i |-> !req_valid_o && !alloc)
  else $error("tme_win_lane: strip request on a disabled lane");

  a_beat_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> 32'(h_slot) < Cfg.HSlots)
  else $error("tme_win_lane: beat of H slot %0d past the ring", h_slot);

  a_read_for_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_en != '0 |-> ref_gnt_o != '0)
  else $error("tme_win_lane: ring read without a grant");

endmodule
