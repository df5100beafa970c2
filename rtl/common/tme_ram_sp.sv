// One-port RAM wrapper
//
// Arrays of up to 4,096 bits are built from flops. Larger arrays are tiled from the one-port
// fakeram7 macros, using the shape that takes the least area. Rows of tiles split the depth and
// columns split the width. Read data appears in the cycle after a read and is undefined after a
// write.
module tme_ram_sp #(
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Width    = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumShapes = 9;

  // Macro shapes. These functions run only at elaboration, so they stay out of line coverage.
  // verilator coverage_off
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0, 1, 2: return 256;
      3: return 2048;
      4: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 32;
      2: return 34;
      3: return 39;
      4: return 64;
      5: return 256;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // Macro area with its 2 um placement halo, in units of 0.01 um2
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 327800;
      1: return 56856;
      2: return 59478;
      3: return 415070;
      4: return 53043;
      5: return 189230;
      6: return 14455;
      7: return 17110;
      default: return 18630;
    endcase
  endfunction

  function automatic int unsigned shape_tiles(int unsigned shape);
    return ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((Width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // Least area, then fewest tiles
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      longint unsigned area = longint'(shape_tiles(shape)) * shape_area(shape);
      longint unsigned best_area = longint'(shape_tiles(best)) * shape_area(best);
      if (area < best_area || (area == best_area && shape_tiles(shape) < shape_tiles(best))) begin
        best = shape;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam int unsigned Shape = best_shape();
  localparam int unsigned MacroDepth = shape_depth(Shape);
  localparam int unsigned MacroWidth = shape_width(Shape);
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowBits = (Rows > 1) ? AddrBits - MacroAddrBits : 1;
  localparam int unsigned PaddedWidth = Cols * MacroWidth;

  if (Depth * Width <= FlopLimit) begin : g_flops
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= memory_q[addr_i];
      end
    end

  end else begin : g_macros
    logic [MacroAddrBits-1:0] macro_addr;
    logic [RowBits-1:0] row;
    logic [RowBits-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [2**RowBits-1:0][PaddedWidth-1:0] tile_rdata;
    logic [PaddedWidth-1:0] read_word;

    // Address split
    if (Rows > 1) begin : g_rows
      assign macro_addr = addr_i[MacroAddrBits-1:0];
      assign row = addr_i[AddrBits-1:MacroAddrBits];
    end else begin : g_one_row
      assign macro_addr = MacroAddrBits'(addr_i);
      assign row = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata_i);

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_enable;
      assign row_enable = en_i && (row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Shape)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          3: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // Rows past the last tile only pad the read select to a power of two
    for (genvar r = Rows; r < 2 ** RowBits; r++) begin : g_no_row
      assign tile_rdata[r] = '0;
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign read_word = tile_rdata[read_row_q];
    assign rdata_o   = read_word[Width-1:0];

    if (PaddedWidth > Width) begin : g_pad
      logic [PaddedWidth-Width-1:0] pad_unused;
      assign pad_unused = read_word[PaddedWidth-1:Width];
    end
  end

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("tme_ram_sp: unknown write enable or address");

  if (Depth < 2 ** AddrBits) begin : g_range_check
    a_addr_range :
    assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth)
    else $error("tme_ram_sp: address %0d past depth %0d", addr_i, Depth);
  end

endmodule
