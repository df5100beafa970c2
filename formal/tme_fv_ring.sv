// Ring slots of one lane and their properties, for the prover
module tme_fv_ring
  import tme_pkg::*;
  import tme_fv_pkg::*;
#(
    parameter  bit          Large       = 1'b0,
    parameter  int unsigned FullSlots   = 6,
    parameter  int unsigned HSlots      = 4,
    parameter  bit          CheckRefine = 1'b1,
    parameter  bit          CheckSearch = 1'b1,
    localparam tme_cfg_t    Cfg         = ring_cfg(Large, FullSlots, HSlots),
    localparam int unsigned SlotBits    = $clog2(Cfg.FullSlots),
    localparam int unsigned HSlotBits   = $clog2(Cfg.HSlots),
    localparam int unsigned RowBits     = $clog2(full_rows(Cfg)),
    localparam int unsigned SlotRange   = 1 << SlotBits,
    localparam int unsigned HSlotRange  = 1 << HSlotBits
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       job_start_i,
    input logic [CtuColCountBits-1:0] ctu_cols_i,
    input logic [     CtuColBits-1:0] tile_first_i,
    input logic [     CtuColBits-1:0] tile_last_i,
    input logic                       alloc_i,
    input logic                       alloc_h_i,
    input logic [     CtuColBits-1:0] alloc_strip_i,
    input logic [     CtuRowBits-1:0] alloc_ctu_y_i,
    input logic                       search_done_i,
    input logic                       window_done_i,
    input logic [     CtuColBits-1:0] done_ctu_x_i,
    input logic [     CtuRowBits-1:0] done_ctu_y_i,
    input logic [     CtuColBits-1:0] window_ctu_x_i,
    input logic [     CtuRowBits-1:0] window_ctu_y_i,
    input logic                       refining_i,
    input logic                       beat_valid_i,
    input logic [       SlotBits-1:0] beat_slot_i,
    input logic [        RowBits-1:0] beat_row_i,
    input logic                       beat_last_row_i,
    input logic                       beat_end_i,
    input logic                       beat_err_i,
    input logic [     CtuColBits-1:0] search_ctu_x_i,
    input logic [     CtuRowBits-1:0] search_ctu_y_i,
    input logic [     CtuColBits-1:0] refine_ctu_x_i,
    input logic [     CtuRowBits-1:0] refine_ctu_y_i
);

  logic alloc_ready;
  logic search_landed;
  logic refine_landed;
  logic [SlotRange-1:0] valid;
  logic [SlotRange-1:0] landed;
  logic [SlotRange-1:0][CtuColBits-1:0] strip;
  logic [SlotRange-1:0][CtuRowBits-1:0] ctu_y;
  logic [SlotRange-1:0] h_use;
  logic [SlotRange-1:0][HSlotBits-1:0] h_slot;
  logic [HSlotRange-1:0] h_valid;
  logic [HSlotRange-1:0][CtuColBits-1:0] h_strip;
  logic [HSlotRange-1:0][CtuRowBits-1:0] h_ctu_y;
  logic write;
  logic [SlotBits-1:0] write_slot;

  tme_fv_ring_dut #(
      .Large    (Large),
      .FullSlots(FullSlots),
      .HSlots   (HSlots)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .ctu_cols_i     (ctu_cols_i),
      .tile_first_i   (tile_first_i),
      .tile_last_i    (tile_last_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc_i),
      .alloc_h_i      (alloc_h_i),
      .alloc_strip_i  (alloc_strip_i),
      .alloc_ctu_y_i  (alloc_ctu_y_i),
      .search_done_i  (search_done_i),
      .window_done_i  (window_done_i),
      .done_ctu_x_i   (done_ctu_x_i),
      .done_ctu_y_i   (done_ctu_y_i),
      .window_ctu_x_i (window_ctu_x_i),
      .window_ctu_y_i (window_ctu_y_i),
      .refining_i     (refining_i),
      .beat_valid_i   (beat_valid_i),
      .beat_slot_i    (beat_slot_i),
      .beat_row_i     (beat_row_i),
      .beat_last_row_i(beat_last_row_i),
      .beat_end_i     (beat_end_i),
      .beat_err_i     (beat_err_i),
      .search_ctu_x_i (search_ctu_x_i),
      .search_ctu_y_i (search_ctu_y_i),
      .search_landed_o(search_landed),
      .refine_ctu_x_i (refine_ctu_x_i),
      .refine_ctu_y_i (refine_ctu_y_i),
      .refine_landed_o(refine_landed),
      .valid_o        (valid),
      .landed_o       (landed),
      .strip_o        (strip),
      .ctu_y_o        (ctu_y),
      .h_use_o        (h_use),
      .h_slot_o       (h_slot),
      .h_valid_o      (h_valid),
      .h_strip_o      (h_strip),
      .h_ctu_y_o      (h_ctu_y),
      .write_o        (write),
      .write_slot_o   (write_slot)
  );

  tme_fv_ring_check #(
      .Slots      (Cfg.FullSlots),
      .HSlots     (Cfg.HSlots),
      .Side       (Cfg.RangeX / StripCols),
      .CheckRefine(CheckRefine),
      .CheckSearch(CheckSearch)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .ctu_cols_i     (ctu_cols_i),
      .tile_first_i   (tile_first_i),
      .tile_last_i    (tile_last_i),
      .alloc_ready_i  (alloc_ready),
      .alloc_i        (alloc_i),
      .alloc_h_i      (alloc_h_i),
      .alloc_strip_i  (alloc_strip_i),
      .alloc_ctu_y_i  (alloc_ctu_y_i),
      .search_done_i  (search_done_i),
      .window_done_i  (window_done_i),
      .done_ctu_x_i   (done_ctu_x_i),
      .done_ctu_y_i   (done_ctu_y_i),
      .window_ctu_x_i (window_ctu_x_i),
      .window_ctu_y_i (window_ctu_y_i),
      .refining_i     (refining_i),
      .beat_valid_i   (beat_valid_i),
      .beat_slot_i    (beat_slot_i),
      .search_ctu_x_i (search_ctu_x_i),
      .search_ctu_y_i (search_ctu_y_i),
      .search_landed_i(search_landed),
      .refine_ctu_x_i (refine_ctu_x_i),
      .refine_ctu_y_i (refine_ctu_y_i),
      .refine_landed_i(refine_landed),
      .valid_i        (valid),
      .landed_i       (landed),
      .strip_i        (strip),
      .ctu_y_i        (ctu_y),
      .h_use_i        (h_use),
      .h_slot_i       (h_slot),
      .h_valid_i      (h_valid),
      .h_strip_i      (h_strip),
      .h_ctu_y_i      (h_ctu_y),
      .write_i        (write),
      .write_slot_i   (write_slot)
  );

endmodule
