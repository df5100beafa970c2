// One patch RAM of a refinement slot
//
// The RAM is cut by macro columns into pieces of at most seven macros, and each piece registers
// its own copy of the enables and addresses, which arrive a cycle ahead of the macro access.
// A folded RAM holds the first half of an entry in its lower rows and the second half in its
// upper rows, so it takes the whole entry and picks the half by the registered upper address bit.
// The defaults are the small build's, which is laid out as a block of its own.
module tme_fme_patch_ram
  import tme_ram_pkg::*;
#(
    parameter  int unsigned Depth      = 128,
    parameter  int unsigned Width      = 1280,
    parameter  bit          Folded     = 1'b1,
    localparam int unsigned AddrBits   = $clog2(Depth),
    localparam int unsigned EntryWidth = Folded ? 2 * Width : Width
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  wr_en_i,
    input  logic [  AddrBits-1:0] wr_addr_i,
    input  logic [EntryWidth-1:0] wr_data_i,
    input  logic                  rd_en_i,
    input  logic [  AddrBits-1:0] rd_addr_i,
    output logic                  rd_en_o,
    output logic [     Width-1:0] rd_data_o
);

  localparam int unsigned MacroWidth = ram_macro(
      ram_best_macro(PortsReadWrite, Depth, Width)
  ).width;
  localparam int unsigned Macros = (Width + MacroWidth - 1) / MacroWidth;

  // A flop reaches seven macros in time before layout
  localparam int unsigned MacrosPerCopy = 7;
  localparam int unsigned Pieces = (Macros + MacrosPerCopy - 1) / MacrosPerCopy;

  for (genvar piece = 0; piece < Pieces; piece++) begin : g_piece
    localparam int unsigned Low = piece * Macros / Pieces * MacroWidth;
    localparam int unsigned High = (piece + 1) * Macros / Pieces * MacroWidth;
    localparam int unsigned PieceWidth = ((High < Width) ? High : Width) - Low;

    // The keep stops synthesis from joining the equal copies back into one register
    (* keep *) logic wr_en_q;
    (* keep *) logic rd_en_q;
    (* keep *) logic [AddrBits-1:0] wr_addr_q;
    (* keep *) logic [AddrBits-1:0] rd_addr_q;
    logic [PieceWidth-1:0] wr_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q <= 1'b0;
        rd_en_q <= 1'b0;
      end else begin
        wr_en_q <= wr_en_i;
        rd_en_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) wr_addr_q <= wr_addr_i;
      if (rd_en_i) rd_addr_q <= rd_addr_i;
    end

    if (Folded) begin : g_half_data
      assign wr_data = wr_addr_q[AddrBits-1] ? wr_data_i[Width+Low+:PieceWidth] :
          wr_data_i[Low+:PieceWidth];
    end else begin : g_whole_data
      assign wr_data = wr_data_i[Low+:PieceWidth];
    end

    tme_ram_1r1w #(
        .Depth(Depth),
        .Width(PieceWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q),
        .wr_addr_i(wr_addr_q),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en_q),
        .rd_addr_i(rd_addr_q),
        .rd_data_o(rd_data_o[Low+:PieceWidth])
    );

    if (piece > 0) begin : g_copy_check
      a_copies_equal :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       wr_en_q == g_piece[0].wr_en_q && rd_en_q == g_piece[0].rd_en_q &&
                       (wr_en_q -> wr_addr_q == g_piece[0].wr_addr_q) &&
                       (rd_en_q -> rd_addr_q == g_piece[0].rd_addr_q))
      else $error("tme_fme_patch_ram: piece %0d differs from the first piece", piece);
    end
  end

  assign rd_en_o = g_piece[0].rd_en_q;

  // The macros leave a read of the row written in the same cycle undefined
  a_no_read_of_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   g_piece[0].wr_en_q && g_piece[0].rd_en_q |->
                   g_piece[0].wr_addr_q != g_piece[0].rd_addr_q)
  else $error("tme_fme_patch_ram: row %0d read in the cycle it is written", g_piece[0].rd_addr_q);

  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wr_en_i, rd_en_i}))
  else $error("tme_fme_patch_ram: unknown write or read enable");

endmodule
