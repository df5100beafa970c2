// One-port RAM wrapper
//
// Arrays of up to 4,096 bits are built from flops. Larger arrays are tiled from the one-port
// fakeram7 macros, using the shape that takes the least area. Rows of tiles split the depth and
// columns split the width. Read data appears in the cycle after a read and is undefined after a
// write.
module tme_ram_sp
  import tme_ram_pkg::*;
#(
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
  localparam ram_macro_e Macro = ram_best_macro(PortsOne, Depth, Width);
  localparam int unsigned MacroDepth = ram_macro(Macro).depth;
  localparam int unsigned MacroWidth = ram_macro(Macro).width;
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
        case (Macro)
          MacroRam256x256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam256x32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam256x34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam2048x39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam128x64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam64x256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam64x21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
                .rd_out (tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRam64x25: begin : g_64x25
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
