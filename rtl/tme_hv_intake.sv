// Beat intake of one lane: truncation to 5 bits and row assembly for the
// source buffers and the H ring
module tme_hv_intake
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned SlotBits = $clog2(Cfg.HSlots)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [WidthBits-1:0] width_i,
    input logic                 bit10_i,

    input logic     beat_valid_i,
    input hv_beat_t beat_i,

    // Source row, padded at the right picture edge
    output logic                                 src_valid_o,
    output logic                                 src_buffer_o,
    output logic [           5:0]                src_row_o,
    output logic                                 src_last_o,
    output logic [CtuColBits-1:0]                src_ctu_x_o,
    output logic [CtuRowBits-1:0]                src_ctu_y_o,
    output logic [   CtuSize-1:0][TruncBits-1:0] src_data_o,

    // Strip row inside the H rows
    output logic                                 h_valid_o,
    output logic [  SlotBits-1:0]                h_slot_o,
    output logic [           7:0]                h_row_o,
    output logic [CtuColBits-1:0]                h_strip_o,
    output logic [CtuRowBits-1:0]                h_ctu_y_o,
    output logic [ StripCols-1:0][TruncBits-1:0] h_data_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataBits / 8;
  localparam int unsigned Narrow = BusBytes;
  localparam int unsigned Wide = BusBytes / 2;
  localparam int unsigned FirstHRow = FmeMarginLeft;
  localparam int unsigned HRows = h_rows(Cfg);

  typedef logic [CtuSize-1:0][TruncBits-1:0] row_t;

  // Beat register
  logic beat_valid_q;
  hv_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) beat_q <= beat_i;
  end

  // Truncation and placement. At 8 bits a beat holds BusBytes samples, at 10
  // bits half as many, each in the low bits of a 16-bit word.
  logic [Narrow-1:0][TruncBits-1:0] narrow;
  logic [Wide-1:0][TruncBits-1:0] wide;
  logic [CtuSize-1:0] covered;
  row_t placed;

  always_comb begin
    for (int k = 0; k < int'(Narrow); k++) narrow[k] = beat_q.data[8*k+3+:TruncBits];
    for (int k = 0; k < int'(Wide); k++) wide[k] = beat_q.data[16*k+5+:TruncBits];
    for (int col = 0; col < CtuSize; col++) begin
      if (bit10_i) begin
        covered[col] = col / Wide == int'(beat_q.beat);
        placed[col]  = wide[col%Wide];
      end else begin
        covered[col] = col / Narrow == int'(beat_q.beat);
        placed[col]  = narrow[col%Narrow];
      end
    end
  end

  // Row assembly, one row in progress per kind
  row_t src_row_q;
  row_t strip_row_q;
  row_t src_merged;
  row_t strip_merged;

  always_comb begin
    for (int col = 0; col < CtuSize; col++) begin
      src_merged[col]   = covered[col] ? placed[col] : src_row_q[col];
      strip_merged[col] = covered[col] ? placed[col] : strip_row_q[col];
    end
  end

  logic source_beat;
  logic strip_beat;

  assign source_beat = beat_valid_q && beat_q.kind == HvSource;
  assign strip_beat  = beat_valid_q && beat_q.kind == HvStrip;

  always_ff @(posedge clk_i) begin
    if (source_beat) src_row_q <= src_merged;
    if (strip_beat) strip_row_q <= strip_merged;
  end

  // Source row out, with the columns right of the picture set to the last one
  logic src_valid_q;
  logic src_buffer_q;
  logic [5:0] src_row_number_q;
  logic src_last_q;
  logic [CtuColBits-1:0] src_ctu_x_q;
  logic [CtuRowBits-1:0] src_ctu_y_q;
  row_t src_full_q;
  logic [6:0] src_cols_q;
  logic [WidthBits-1:0] cols_left;

  assign cols_left = width_i - WidthBits'({beat_q.ctu_x, 6'd0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q <= 1'b0;
      src_valid_o <= 1'b0;
    end else begin
      src_valid_q <= source_beat && beat_q.row_end;
      src_valid_o <= src_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_beat && beat_q.row_end) begin
      src_buffer_q <= beat_q.slot[0];
      src_row_number_q <= beat_q.row[5:0];
      src_last_q <= beat_q.last;
      src_ctu_x_q <= beat_q.ctu_x;
      src_ctu_y_q <= beat_q.ctu_y;
      src_full_q <= src_merged;
      src_cols_q <= (cols_left > WidthBits'(CtuSize)) ? 7'(CtuSize) : cols_left[6:0];
    end
    src_buffer_o <= src_buffer_q;
    src_row_o <= src_row_number_q;
    src_last_o <= src_last_q;
    src_ctu_x_o <= src_ctu_x_q;
    src_ctu_y_o <= src_ctu_y_q;
    for (int col = 0; col < CtuSize; col++) begin
      src_data_o[col] <= (col >= int'(src_cols_q)) ? src_full_q[6'(src_cols_q-1'b1)] :
          src_full_q[col];
    end
  end

  // Strip row out. Rows above and below the H rows only feed the
  // full-precision ring.
  logic [7:0] h_row;

  assign h_row = beat_q.row - 8'(FirstHRow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_o <= 1'b0;
    end else begin
      h_valid_o <= strip_beat && beat_q.row_end && beat_q.row >= 8'(FirstHRow) && h_row < 8'(HRows);
    end
  end

  always_ff @(posedge clk_i) begin
    if (strip_beat && beat_q.row_end) begin
      h_slot_o  <= beat_q.slot[SlotBits-1:0];
      h_row_o   <= h_row;
      h_strip_o <= beat_q.strip;
      h_ctu_y_o <= beat_q.ctu_y;
      h_data_o  <= strip_merged;
    end
  end

  // Fields not used here
  logic unused_beat;
  assign unused_beat = ^{beat_q.data, beat_q.slot};

  // Checks
  a_beat_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_q |-> int'(beat_q.beat) * (bit10_i ? Wide : Narrow) < CtuSize)
  else $error("tme_hv_intake: beat %0d past the end of a row", beat_q.beat);

endmodule
