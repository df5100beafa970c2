// tme_win_ring with its slot tables brought out, no sample data and no reads
module tme_fv_ring_dut
  import tme_pkg::*;
  import tme_fv_pkg::*;
#(
    parameter  bit          Large      = 1'b0,
    parameter  int unsigned FullSlots  = 6,
    parameter  int unsigned HSlots     = 4,
    localparam tme_cfg_t    Cfg        = ring_cfg(Large, FullSlots, HSlots),
    localparam int unsigned SlotBits   = $clog2(Cfg.FullSlots),
    localparam int unsigned HSlotBits  = $clog2(Cfg.HSlots),
    localparam int unsigned RowBits    = $clog2(full_rows(Cfg)),
    localparam int unsigned SlotRange  = 1 << SlotBits,
    localparam int unsigned HSlotRange = 1 << HSlotBits
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       job_start_i,
    input  logic [CtuColCountBits-1:0]                 ctu_cols_i,
    input  logic [     CtuColBits-1:0]                 tile_first_i,
    input  logic [     CtuColBits-1:0]                 tile_last_i,
    output logic                                       alloc_ready_o,
    input  logic                                       alloc_i,
    input  logic                                       alloc_h_i,
    input  logic [     CtuColBits-1:0]                 alloc_strip_i,
    input  logic [     CtuRowBits-1:0]                 alloc_ctu_y_i,
    input  logic                                       search_done_i,
    input  logic                                       window_done_i,
    input  logic [     CtuColBits-1:0]                 done_ctu_x_i,
    input  logic [     CtuRowBits-1:0]                 done_ctu_y_i,
    input  logic [     CtuColBits-1:0]                 window_ctu_x_i,
    input  logic [     CtuRowBits-1:0]                 window_ctu_y_i,
    input  logic                                       refining_i,
    input  logic                                       beat_valid_i,
    input  logic [       SlotBits-1:0]                 beat_slot_i,
    input  logic [        RowBits-1:0]                 beat_row_i,
    input  logic                                       beat_last_row_i,
    input  logic                                       beat_end_i,
    input  logic                                       beat_err_i,
    input  logic [     CtuColBits-1:0]                 search_ctu_x_i,
    input  logic [     CtuRowBits-1:0]                 search_ctu_y_i,
    output logic                                       search_landed_o,
    input  logic [     CtuColBits-1:0]                 refine_ctu_x_i,
    input  logic [     CtuRowBits-1:0]                 refine_ctu_y_i,
    output logic                                       refine_landed_o,
    output logic [      SlotRange-1:0]                 valid_o,
    output logic [      SlotRange-1:0]                 landed_o,
    output logic [      SlotRange-1:0][CtuColBits-1:0] strip_o,
    output logic [      SlotRange-1:0][CtuRowBits-1:0] ctu_y_o,
    output logic [      SlotRange-1:0]                 h_use_o,
    output logic [      SlotRange-1:0][ HSlotBits-1:0] h_slot_o,
    output logic [     HSlotRange-1:0]                 h_valid_o,
    output logic [     HSlotRange-1:0][CtuColBits-1:0] h_strip_o,
    output logic [     HSlotRange-1:0][CtuRowBits-1:0] h_ctu_y_o,
    output logic                                       write_o,
    output logic [       SlotBits-1:0]                 write_slot_o
);

  localparam int unsigned Slots = Cfg.FullSlots;
  localparam int unsigned Banks = Cfg.FmeRate / 64;
  localparam int unsigned BankRowBits = $clog2((full_rows(Cfg) + Banks - 1) / Banks);

  logic [SlotBits-1:0] alloc_slot;
  logic [HSlotBits-1:0] beat_h_slot;
  logic beat_h;
  logic [CtuColBits-1:0] beat_strip;
  logic [CtuRowBits-1:0] beat_ctu_y;
  logic search_err;
  logic refine_err;
  logic [Slots-1:0] slot_ready;
  logic [Slots-1:0][CtuColBits-1:0] slot_strip;
  logic [Slots-1:0][CtuRowBits-1:0] slot_ctu_y;
  logic [Slots-1:0][Banks-1:0][StripCols-1:0][Cfg.SampleBits-1:0] rd_data;

  tme_win_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .width_i        (WidthBits'(64)),
      .bit10_i        (1'b0),
      .ctu_cols_i     (ctu_cols_i),
      .tile_first_i   (tile_first_i),
      .tile_last_i    (tile_last_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_i        (alloc_i),
      .alloc_h_i      (alloc_h_i),
      .alloc_strip_i  (alloc_strip_i),
      .alloc_ctu_y_i  (alloc_ctu_y_i),
      .alloc_slot_o   (alloc_slot),
      .search_done_i  (search_done_i),
      .window_done_i  (window_done_i),
      .done_ctu_x_i   (done_ctu_x_i),
      .done_ctu_y_i   (done_ctu_y_i),
      .window_ctu_x_i (window_ctu_x_i),
      .window_ctu_y_i (window_ctu_y_i),
      .beat_valid_i   (beat_valid_i),
      .beat_slot_i    (beat_slot_i),
      .beat_row_i     (beat_row_i),
      .beat_last_row_i(beat_last_row_i),
      .beat_index_i   (2'd0),
      .beat_end_i     (beat_end_i),
      .beat_err_i     (beat_err_i),
      .beat_data_i    ('0),
      .beat_h_o       (beat_h),
      .beat_h_slot_o  (beat_h_slot),
      .beat_strip_o   (beat_strip),
      .beat_ctu_y_o   (beat_ctu_y),
      .search_ctu_x_i (search_ctu_x_i),
      .search_ctu_y_i (search_ctu_y_i),
      .search_landed_o(search_landed_o),
      .search_err_o   (search_err),
      .refine_ctu_x_i (refine_ctu_x_i),
      .refine_ctu_y_i (refine_ctu_y_i),
      .refine_landed_o(refine_landed_o),
      .refine_err_o   (refine_err),
      .refining_i     (refining_i),
      .slot_ready_o   (slot_ready),
      .slot_strip_o   (slot_strip),
      .slot_ctu_y_o   (slot_ctu_y),
      .rd_en_i        ('0),
      .rd_row_i       ('0),
      .rd_data_o      (rd_data)
  );

  assign valid_o = u_ring.valid_q;
  assign landed_o = u_ring.landed_q;
  assign strip_o = u_ring.strip_q;
  assign ctu_y_o = u_ring.ctu_y_q;
  assign h_use_o = u_ring.h_use_q;
  assign h_slot_o = u_ring.h_slot_q;
  assign h_valid_o = u_ring.h_valid_q;
  assign h_strip_o = u_ring.h_strip_q;
  assign h_ctu_y_o = u_ring.h_ctu_y_q;
  assign write_o = u_ring.write_q;
  assign write_slot_o = u_ring.write_slot_q;

  logic unused;
  assign unused = ^{alloc_slot, beat_h, beat_h_slot, beat_strip, beat_ctu_y, search_err, refine_err,
                    slot_ready, slot_strip, slot_ctu_y, rd_data};

endmodule
