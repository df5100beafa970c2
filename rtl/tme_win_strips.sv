// Strip fetch of one lane: the strips of each CTU in raster order, one row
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

    input logic [           12:0] width_i,
    input logic [           12:0] height_i,
    input logic                   bit10_i,
    input logic [            6:0] ctu_cols_i,
    input logic [            5:0] ctu_rows_i,
    input logic [AxiAddrBits-1:0] base_i,
    input logic [AxiAddrBits-1:0] stride_i,

    input  logic                alloc_ready_i,
    output logic                alloc_o,
    output logic [         5:0] alloc_strip_o,
    output logic [         5:0] alloc_ctu_y_o,
    input  logic [SlotBits-1:0] alloc_slot_i,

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
  logic [5:0] ctu_x_q;
  logic [5:0] ctu_y_q;
  logic [6:0] strip_q;
  logic [6:0] strip_last_q;
  logic [12:0] row_q;
  logic [12:0] row_last_q;
  logic [7:0] fetch_row_q;
  logic [SlotBits-1:0] slot_q;
  logic [AxiAddrBits-1:0] addr_q;
  logic [AxiAddrBits-1:0] ctu_row_addr_q;
  logic [AxiAddrBits-1:0] margin_q;
  logic [AxiAddrBits-1:0] first_addr_q;
  logic [4:0] beats_q;

  // Job fields, held from the job start
  logic [12:0] width_q;
  logic [12:0] height_q;
  logic bit10_q;
  logic [6:0] ctu_cols_q;
  logic [5:0] ctu_rows_q;
  logic [AxiAddrBits-1:0] base_q;
  logic [AxiAddrBits-1:0] stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q <= '0;
      height_q <= '0;
      bit10_q <= 1'b0;
      ctu_cols_q <= '0;
      ctu_rows_q <= '0;
      base_q <= '0;
      stride_q <= '0;
    end else if (start_i) begin
      width_q <= width_i;
      height_q <= height_i;
      bit10_q <= bit10_i;
      ctu_cols_q <= ctu_cols_i;
      ctu_rows_q <= ctu_rows_i;
      base_q <= base_i;
      stride_q <= stride_i;
    end
  end

  // First and last picture row of the strips of a CTU row
  logic [13:0] top_row;
  logic [13:0] bottom_row;
  logic [12:0] first_row;
  logic [12:0] last_row;
  logic [12:0] cols_left;
  logic [ 7:0] strip_bytes;

  assign top_row = 14'({ctu_y_q, 6'd0}) - 14'(Above);
  assign bottom_row = 14'({ctu_y_q, 6'd0}) + 14'(Below);
  assign first_row = top_row[13] ? '0 : top_row[12:0];
  assign last_row = (bottom_row >= 14'(height_q)) ? height_q - 1'b1 : bottom_row[12:0];
  assign cols_left = width_q - {strip_q[5:0], 6'd0};
  assign strip_bytes = ((cols_left > 13'(StripCols)) ? 8'(StripCols) : cols_left[7:0]) << bit10_q;

  // Address of the first row, a cycle behind the CTU row. A strip starts
  // at least one cycle after the CTU row moves, in StCtu. The margin is
  // ready two cycles after the job start and only counts from the second
  // CTU row on, since the first always starts at the top of the picture.
  always_ff @(posedge clk_i) begin
    margin_q <= stride_q * Above;
    first_addr_q <= top_row[13] ? base_q : ctu_row_addr_q - margin_q;
  end

  logic last_ctu;
  assign last_ctu = 7'(ctu_x_q) == ctu_cols_q - 1'b1 && ctu_y_q == ctu_rows_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      ctu_x_q <= '0;
      ctu_y_q <= '0;
      strip_q <= '0;
      strip_last_q <= '0;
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
      ctu_x_q <= '0;
      ctu_y_q <= '0;
      ctu_row_addr_q <= base_i;
      done_o <= !enable_i;
    end else if (stop_i) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        // Strips 0 to Side for the first CTU of a row, strip cx + Side after
        StCtu: begin
          if (ctu_x_q == '0) begin
            strip_q <= '0;
            strip_last_q <= (ctu_cols_q > 7'(Side)) ? 7'(Side) : ctu_cols_q - 1'b1;
            state_q <= StAlloc;
          end else if (7'(ctu_x_q) + 7'(Side) < ctu_cols_q) begin
            strip_q <= 7'(ctu_x_q) + 7'(Side);
            strip_last_q <= 7'(ctu_x_q) + 7'(Side);
            state_q <= StAlloc;
          end else if (last_ctu) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end else if (7'(ctu_x_q) == ctu_cols_q - 1'b1) begin
            ctu_x_q <= '0;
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
            addr_q <= first_addr_q + AxiAddrBits'({strip_q[5:0], 6'd0} << bit10_q);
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
                state_q <= StAlloc;
              end else if (last_ctu) begin
                state_q <= StIdle;
                done_o  <= 1'b1;
              end else begin
                state_q <= StCtu;
                if (7'(ctu_x_q) == ctu_cols_q - 1'b1) begin
                  ctu_x_q <= '0;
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
  assign alloc_strip_o = strip_q[5:0];
  assign alloc_ctu_y_o = ctu_y_q;

  // Tag: slot, strip row counted from the top of the fetch, last row
  assign req_valid_o = state_q == StRows;
  assign req_o.addr = addr_q;
  assign req_o.beats = beats_q;
  assign req_o.tag = 16'({row_q == row_last_q, fetch_row_q, slot_q});

  // Checks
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
