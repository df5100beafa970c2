// Strip fetch of one lane: the strips of each CTU in tile scan, one row
// request per cycle, each strip started only when the ring gives it a slot
module tme_win_strips
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned SlotBits = $clog2(Cfg.FullSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input logic enable_i,

    input logic [      WidthBits-1:0] width_i,
    input logic [     HeightBits-1:0] height_i,
    input logic                       bit10_i,
    input logic [CtuColCountBits-1:0] ctu_cols_i,
    input logic [CtuRowCountBits-1:0] ctu_rows_i,
    input logic [     CtuColBits-1:0] tile_first_i,
    input logic [     CtuColBits-1:0] tile_last_i,
    input logic [    AxiAddrBits-1:0] base_i,
    input logic [    AxiAddrBits-1:0] stride_i,

    input  logic                  alloc_ready_i,
    output logic                  alloc_o,
    output logic                  alloc_h_o,
    output logic [CtuColBits-1:0] alloc_strip_o,
    output logic [CtuRowBits-1:0] alloc_ctu_y_o,
    input  logic [  SlotBits-1:0] alloc_slot_i,

    output logic    req_valid_o,
    input  logic    req_ready_i,
    output rd_req_t req_o,

    output logic done_o
);

  localparam int unsigned Side = Cfg.RangeX / StripCols;
  localparam int unsigned Above = Cfg.RangeY + FmeMarginLeft;
  localparam int unsigned Below = CtuSize - 1 + Cfg.RangeY + FmeMarginRight;
  localparam int unsigned BusLog = $clog2(Cfg.AxiDataBits / 8);

  typedef enum logic [1:0] {
    StIdle,
    StCtu,
    StAlloc,
    StRows
  } state_e;

  state_e state_q;
  logic [CtuColBits-1:0] ctu_x_q;
  logic [CtuRowBits-1:0] ctu_y_q;
  logic [CtuColBits-1:0] strip_q;
  logic [CtuColBits-1:0] strip_last_q;
  logic h_q;
  logic [HeightBits-1:0] row_q;
  logic [HeightBits-1:0] row_last_q;
  logic [7:0] fetch_row_q;
  logic [SlotBits-1:0] slot_q;
  logic [AxiAddrBits-1:0] addr_q;
  logic [AxiAddrBits-1:0] ctu_row_addr_q;
  logic [AxiAddrBits-1:0] margin_q;
  logic [AxiAddrBits-1:0] first_addr_q;
  logic [4:0] beats_q;

  // Job fields, held from the job start
  logic [WidthBits-1:0] width_q;
  logic [HeightBits-1:0] height_q;
  logic bit10_q;
  logic [CtuColCountBits-1:0] ctu_cols_q;
  logic [CtuRowCountBits-1:0] ctu_rows_q;
  logic [CtuColBits-1:0] tile_first_q;
  logic [CtuColBits-1:0] tile_last_q;
  logic [AxiAddrBits-1:0] base_q;
  logic [AxiAddrBits-1:0] stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q <= '0;
      height_q <= '0;
      bit10_q <= 1'b0;
      ctu_cols_q <= '0;
      ctu_rows_q <= '0;
      tile_first_q <= '0;
      tile_last_q <= '0;
      base_q <= '0;
      stride_q <= '0;
    end else if (start_i) begin
      width_q <= width_i;
      height_q <= height_i;
      bit10_q <= bit10_i;
      ctu_cols_q <= ctu_cols_i;
      ctu_rows_q <= ctu_rows_i;
      tile_first_q <= tile_first_i;
      tile_last_q <= tile_last_i;
      base_q <= base_i;
      stride_q <= stride_i;
    end
  end

  // First and last picture row of the strips of a CTU row
  localparam int unsigned RowSpan = HeightBits + 1;

  logic [RowSpan-1:0] top_row;
  logic [RowSpan-1:0] bottom_row;
  logic [HeightBits-1:0] first_row;
  logic [HeightBits-1:0] last_row;
  logic [WidthBits-1:0] cols_left;
  logic [7:0] strip_bytes;

  assign top_row = RowSpan'({ctu_y_q, 6'd0}) - RowSpan'(Above);
  assign bottom_row = RowSpan'({ctu_y_q, 6'd0}) + RowSpan'(Below);
  assign first_row = top_row[RowSpan-1] ? '0 : top_row[HeightBits-1:0];
  assign last_row = (bottom_row >= RowSpan'(height_q)) ? height_q - 1'b1 :
      bottom_row[HeightBits-1:0];
  assign cols_left = width_q - WidthBits'({strip_q, 6'd0});
  assign strip_bytes = ((cols_left > WidthBits'(StripCols)) ? 8'(StripCols) : cols_left[7:0]) <<
      bit10_q;

  // Address of the first row, a cycle behind the CTU row. A strip starts
  // at least one cycle after the CTU row moves, in StCtu. The margin is
  // ready two cycles after the job start and only counts from the second
  // CTU row on, since the first always starts at the top of the picture.
  always_ff @(posedge clk_i) begin
    margin_q <= stride_q * Above;
    first_addr_q <= top_row[RowSpan-1] ? base_q : ctu_row_addr_q - margin_q;
  end

  // Strips of a CTU. The first CTU of a tile row fetches from Side + 1 strips to its left and the
  // last one Side + 1 strips to its right, because no CTU of the tile fetches these for their
  // refinement windows. Every other CTU fetches the strip Side columns to its right, and only
  // strips inside the picture are fetched. Strips that no search window of the tile reaches take
  // no H slot.
  localparam int unsigned SpanBits = CtuColBits + 2;

  logic tile_first_col;
  logic tile_last_col;
  logic [SpanBits-1:0] span_low;
  logic [SpanBits-1:0] span_high;
  logic [SpanBits-1:0] picture_last;
  logic [SpanBits-1:0] first_strip;
  logic [SpanBits-1:0] last_strip;
  logic any_strip;

  assign tile_first_col = ctu_x_q == tile_first_q;
  assign tile_last_col = ctu_x_q == tile_last_q;
  assign picture_last = SpanBits'(ctu_cols_q) - 1'b1;
  assign span_low = tile_first_col ? SpanBits'(ctu_x_q) - SpanBits'(Side + 1) :
      SpanBits'(ctu_x_q) + SpanBits'(Side);
  assign span_high = SpanBits'(ctu_x_q) + (tile_last_col ? SpanBits'(Side + 1) : SpanBits'(Side));
  assign first_strip = span_low[SpanBits-1] ? '0 : span_low;
  assign last_strip = (span_high > picture_last) ? picture_last : span_high;
  assign any_strip = first_strip <= last_strip;

  function automatic logic searched_strip(
      logic [CtuColBits-1:0] strip, logic [CtuColBits-1:0] first, logic [CtuColBits-1:0] last);
    return SpanBits'(strip) + SpanBits'(Side) >= SpanBits'(first) &&
        SpanBits'(strip) <= SpanBits'(last) + SpanBits'(Side);
  endfunction

  logic last_ctu;
  assign last_ctu = tile_last_col && CtuRowCountBits'(ctu_y_q) == ctu_rows_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      ctu_x_q <= '0;
      ctu_y_q <= '0;
      strip_q <= '0;
      strip_last_q <= '0;
      h_q <= 1'b0;
      row_q <= '0;
      row_last_q <= '0;
      fetch_row_q <= '0;
      slot_q <= '0;
      addr_q <= '0;
      ctu_row_addr_q <= '0;
      beats_q <= '0;
      done_o <= 1'b0;
    end else if (start_i) begin
      state_q <= enable_i ? StCtu : StIdle;
      ctu_x_q <= tile_first_i;
      ctu_y_q <= '0;
      ctu_row_addr_q <= base_i;
      done_o <= !enable_i;
    end else if (stop_i) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StCtu: begin
          if (any_strip) begin
            strip_q <= CtuColBits'(first_strip);
            strip_last_q <= CtuColBits'(last_strip);
            h_q <= searched_strip(CtuColBits'(first_strip), tile_first_q, tile_last_q);
            state_q <= StAlloc;
          end else if (last_ctu) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end else if (tile_last_col) begin
            ctu_x_q <= tile_first_q;
            ctu_y_q <= ctu_y_q + 1'b1;
            ctu_row_addr_q <= ctu_row_addr_q + (stride_q << 6);
          end else begin
            ctu_x_q <= ctu_x_q + 1'b1;
          end
        end

        StAlloc: begin
          if (alloc_ready_i) begin
            state_q <= StRows;
            slot_q <= alloc_slot_i;
            row_q <= first_row;
            row_last_q <= last_row;
            fetch_row_q <= 8'(14'(first_row) - top_row);
            addr_q <= first_addr_q + AxiAddrBits'({strip_q, 6'd0} << bit10_q);
            beats_q <= 5'((strip_bytes + 8'((1 << BusLog) - 1)) >> BusLog);
          end
        end

        StRows: begin
          if (req_ready_i) begin
            row_q <= row_q + 1'b1;
            fetch_row_q <= fetch_row_q + 1'b1;
            addr_q <= addr_q + stride_q;
            if (row_q == row_last_q) begin
              if (strip_q != strip_last_q) begin
                strip_q <= strip_q + 1'b1;
                h_q <= searched_strip(strip_q + 1'b1, tile_first_q, tile_last_q);
                state_q <= StAlloc;
              end else if (last_ctu) begin
                state_q <= StIdle;
                done_o  <= 1'b1;
              end else begin
                state_q <= StCtu;
                if (tile_last_col) begin
                  ctu_x_q <= tile_first_q;
                  ctu_y_q <= ctu_y_q + 1'b1;
                  ctu_row_addr_q <= ctu_row_addr_q + (stride_q << 6);
                end else begin
                  ctu_x_q <= ctu_x_q + 1'b1;
                end
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  assign alloc_o = state_q == StAlloc && alloc_ready_i && !start_i && !stop_i;
  assign alloc_h_o = h_q;
  assign alloc_strip_o = strip_q;
  assign alloc_ctu_y_o = ctu_y_q;

  // Tag: slot, strip row counted from the top of the fetch, last row
  assign req_valid_o = state_q == StRows;
  assign req_o.addr = addr_q;
  assign req_o.beats = beats_q;
  assign req_o.tag = 16'({row_q == row_last_q, fetch_row_q, slot_q});

  // Checks
  a_strip_in_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StAlloc |-> CtuColCountBits'(strip_q) < ctu_cols_q)
  else $error("tme_win_strips: strip %0d outside the picture", strip_q);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop_i || start_i)
                   req_valid_o && !req_ready_i && !stop_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tme_win_strips: request changed before it was taken");

  a_row_in_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o |-> row_q < height_q && fetch_row_q < 8'(full_rows(
      Cfg
  )))
  else $error("tme_win_strips: row %0d outside the picture or the strip", row_q);

endmodule
