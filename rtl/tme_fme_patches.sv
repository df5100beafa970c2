// Patch buffers of one refinement slot
//
// The buffers hold the entries of three groups, PerBuffer each, and a slot reads or writes one
// whole entry a cycle. Three buffers fill only three quarters of a power-of-two macro depth, so
// where it takes less macro area we cut every entry in two halves and keep them in three RAMs of
// two buffers' depth: buffer b has its first half in RAM b and its second half in the upper rows
// of RAM b+1 (mod 3). An entry then takes one row in each of two RAMs, and every RAM is full.
// Otherwise one RAM holds the whole entry. Reads and writes arrive a cycle ahead, and every run
// of a few macro columns registers its own copy of the enables and addresses.
module tme_fme_patches
  import tme_ram_pkg::*;
#(
    parameter  int unsigned PerBuffer = 16,
    parameter  int unsigned Width     = 32,
    localparam int unsigned Depth     = 3 * PerBuffer,
    localparam int unsigned AddrBits  = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                wr_next_en_i,
    input  logic [AddrBits-1:0] wr_next_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic                rd_next_en_i,
    input  logic [AddrBits-1:0] rd_next_addr_i,
    output logic [   Width-1:0] rd_data_o
);

  localparam int unsigned IndexBits = $clog2(PerBuffer);
  localparam int unsigned HalfWidth = Width / 2;

  // Macro area of one RAM, in the units of the macro table; flops count as none
  // verilator coverage_off
  function automatic longint unsigned ram_area(int unsigned depth, int unsigned width);
    ram_macro_e macro;
    if (depth * width <= 4096) return 0;
    macro = ram_best_macro(PortsReadWrite, depth, width);
    return longint'(ram_tiles(macro, depth, width)) * ram_macro(macro).area;
  endfunction
  // verilator coverage_on

  localparam bit Folded = 3 * ram_area(2 * PerBuffer, HalfWidth) < ram_area(Depth, Width);
  localparam int unsigned Rams = Folded ? 3 : 1;
  localparam int unsigned RamDepth = Folded ? 2 * PerBuffer : Depth;
  localparam int unsigned RamWidth = Folded ? HalfWidth : Width;
  localparam int unsigned RamAddrBits = $clog2(RamDepth);
  localparam int unsigned MacroWidth = ram_macro(
      ram_best_macro(PortsReadWrite, RamDepth, RamWidth)
  ).width;
  localparam int unsigned Macros = (RamWidth + MacroWidth - 1) / MacroWidth;

  // A flop reaches seven macros in time before layout, so each RAM is cut by macro columns into
  // pieces of at most seven, and each piece has its own copy of the enable and address registers
  localparam int unsigned MacrosPerCopy = 7;
  localparam int unsigned Pieces = (Macros + MacrosPerCopy - 1) / MacrosPerCopy;

  // Requests in the cycle of their macro access
  logic write_q;
  logic read_q;
  logic [AddrBits-1:0] write_addr_q;
  logic [AddrBits-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      write_q <= wr_next_en_i;
      read_q  <= rd_next_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_next_en_i) write_addr_q <= wr_next_addr_i;
    if (rd_next_en_i) read_addr_q <= rd_next_addr_i;
  end

  logic [Rams-1:0][RamWidth-1:0] ram_data;
  logic [Rams-1:0] ram_read_q;

  for (genvar ram = 0; ram < Rams; ram++) begin : g_ram
    logic wr_enable;
    logic rd_enable;
    logic [RamAddrBits-1:0] wr_address;
    logic [RamAddrBits-1:0] rd_address;

    if (Folded) begin : g_half
      localparam logic [1:0] Lower = 2'(ram);
      localparam logic [1:0] Upper = 2'((ram + 2) % 3);
      logic [1:0] wr_buffer;
      logic [1:0] rd_buffer;

      assign wr_buffer  = wr_next_addr_i[AddrBits-1-:2];
      assign rd_buffer  = rd_next_addr_i[AddrBits-1-:2];

      assign wr_enable  = wr_next_en_i && (wr_buffer == Lower || wr_buffer == Upper);
      assign rd_enable  = rd_next_en_i && (rd_buffer == Lower || rd_buffer == Upper);
      assign wr_address = {wr_buffer == Upper, wr_next_addr_i[IndexBits-1:0]};
      assign rd_address = {rd_buffer == Upper, rd_next_addr_i[IndexBits-1:0]};
    end else begin : g_whole
      assign wr_enable  = wr_next_en_i;
      assign rd_enable  = rd_next_en_i;
      assign wr_address = wr_next_addr_i;
      assign rd_address = rd_next_addr_i;
    end

    for (genvar piece = 0; piece < Pieces; piece++) begin : g_piece
      localparam int unsigned Low = piece * Macros / Pieces * MacroWidth;
      localparam int unsigned High = (piece + 1) * Macros / Pieces * MacroWidth;
      localparam int unsigned PieceWidth = ((High < RamWidth) ? High : RamWidth) - Low;

      // The keep stops synthesis from joining the equal copies back into one register
      (* keep *) logic wr_en_q;
      (* keep *) logic rd_en_q;
      (* keep *) logic [RamAddrBits-1:0] wr_addr_q;
      (* keep *) logic [RamAddrBits-1:0] rd_addr_q;
      logic [PieceWidth-1:0] wr_data;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_en_q <= 1'b0;
          rd_en_q <= 1'b0;
        end else begin
          wr_en_q <= wr_enable;
          rd_en_q <= rd_enable;
        end
      end

      always_ff @(posedge clk_i) begin
        if (wr_enable) wr_addr_q <= wr_address;
        if (rd_enable) rd_addr_q <= rd_address;
      end

      // A folded RAM takes the second half of the entry into its upper rows
      if (Folded) begin : g_half_data
        assign wr_data = wr_addr_q[RamAddrBits-1] ? wr_data_i[HalfWidth+Low+:PieceWidth] :
            wr_data_i[Low+:PieceWidth];
      end else begin : g_whole_data
        assign wr_data = wr_data_i[Low+:PieceWidth];
      end

      tme_ram_1r1w #(
          .Depth(RamDepth),
          .Width(PieceWidth)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en_q),
          .wr_addr_i(wr_addr_q),
          .wr_data_i(wr_data),
          .rd_en_i  (rd_en_q),
          .rd_addr_i(rd_addr_q),
          .rd_data_o(ram_data[ram][Low+:PieceWidth])
      );

      if (piece > 0) begin : g_copy_check
        a_copies_equal :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         wr_en_q == g_piece[0].wr_en_q && rd_en_q == g_piece[0].rd_en_q &&
                         (wr_en_q -> wr_addr_q == g_piece[0].wr_addr_q) &&
                         (rd_en_q -> rd_addr_q == g_piece[0].rd_addr_q))
        else $error("tme_fme_patches: RAM %0d piece %0d differs from its first piece", ram, piece);
      end
    end

    assign ram_read_q[ram] = g_piece[0].rd_en_q;
  end

  if (Folded) begin : g_folded
    logic [1:0] read_buffer_q;

    always_ff @(posedge clk_i) begin
      if (read_q) read_buffer_q <= read_addr_q[AddrBits-1-:2];
    end

    // Halves back in order
    always_comb begin
      case (read_buffer_q)
        2'd0: rd_data_o = {ram_data[1], ram_data[0]};
        2'd1: rd_data_o = {ram_data[2], ram_data[1]};
        default: rd_data_o = {ram_data[0], ram_data[2]};
      endcase
    end

    a_two_rams :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_q ? $countones(
        ram_read_q
    ) == 2 : ram_read_q == '0)
    else $error("tme_fme_patches: read of %0d RAMs rather than two", $countones(ram_read_q));
  end else begin : g_plain
    assign rd_data_o = ram_data;

    a_one_ram :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read_q[0] == read_q)
    else $error("tme_fme_patches: RAM read enable differs from the request");
  end

  // The macros leave a read of the entry written in the same cycle undefined
  a_no_read_of_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_q && read_q |-> write_addr_q != read_addr_q)
  else $error("tme_fme_patches: entry %0d read in the cycle it is written", read_addr_q);

endmodule
