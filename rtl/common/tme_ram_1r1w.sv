// Two-port RAM wrapper, one read and one write port
//
// Arrays of up to 4,096 bits are built from flops. Larger arrays are tiled from the fakeregfile
// macros, using the shape that takes the least area, with the write mask tied high. A
// read of the address written in the same cycle is not allowed, because the macros leave its data
// undefined, so a caller that needs it must bypass around the RAM.
module tme_ram_1r1w
  import tme_ram_pkg::*;
#(
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Width    = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam ram_macro_e Macro = ram_best_macro(PortsReadWrite, Depth, Width);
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
      if (wr_en_i) begin
        memory_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= memory_q[rd_addr_i];
      end
    end

  end else begin : g_macros
    logic [MacroAddrBits-1:0] wr_macro_addr;
    logic [MacroAddrBits-1:0] rd_macro_addr;
    logic [RowBits-1:0] wr_row;
    logic [RowBits-1:0] rd_row;
    logic [RowBits-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [2**RowBits-1:0][PaddedWidth-1:0] tile_rdata;
    logic [PaddedWidth-1:0] read_word;

    // Address split
    if (Rows > 1) begin : g_rows
      assign wr_macro_addr = wr_addr_i[MacroAddrBits-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrBits-1:0];
      assign wr_row = wr_addr_i[AddrBits-1:MacroAddrBits];
      assign rd_row = rd_addr_i[AddrBits-1:MacroAddrBits];
    end else begin : g_one_row
      assign wr_macro_addr = MacroAddrBits'(wr_addr_i);
      assign rd_macro_addr = MacroAddrBits'(rd_addr_i);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign padded_wdata = PaddedWidth'(wr_data_i);

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wr_enable;
      logic rd_enable;
      assign wr_enable = wr_en_i && (wr_row == RowBits'(r));
      assign rd_enable = rd_en_i && (rd_row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Macro)
          MacroRf128x64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wr_enable),
                .waddr_in (wr_macro_addr),
                .wdata_in (padded_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (rd_enable),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          MacroRf64x64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wr_enable),
                .waddr_in (wr_macro_addr),
                .wdata_in (padded_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (rd_enable),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (wr_enable),
                .waddr_in (wr_macro_addr),
                .wdata_in (padded_wdata[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (rd_enable),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rdata[r][c*MacroWidth+:MacroWidth])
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
      if (rd_en_i) begin
        read_row_q <= rd_row;
      end
    end

    assign read_word = tile_rdata[read_row_q];
    assign rd_data_o = read_word[Width-1:0];

    if (PaddedWidth > Width) begin : g_pad
      logic [PaddedWidth-Width-1:0] pad_unused;
      assign pad_unused = read_word[PaddedWidth-1:Width];
    end
  end

  // Checks
  a_write_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i))
  else $error("tme_ram_1r1w: unknown write address");

  a_read_known :
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("tme_ram_1r1w: unknown read address");

  a_no_collision :
  assert property (@(posedge clk_i) rd_en_i && wr_en_i |-> rd_addr_i != wr_addr_i)
  else $error("tme_ram_1r1w: read and write of address %0d in one cycle", rd_addr_i);

  if (Depth < 2 ** AddrBits) begin : g_range_check
    a_write_range :
    assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < Depth)
    else $error("tme_ram_1r1w: write address %0d past depth %0d", wr_addr_i, Depth);

    a_read_range :
    assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < Depth)
    else $error("tme_ram_1r1w: read address %0d past depth %0d", rd_addr_i, Depth);
  end

endmodule
