// Patch buffers of one refinement slot
//
// The buffers hold the entries of three groups, PerBuffer each, and a slot reads or writes one
// whole entry a cycle. Three buffers fill only three quarters of a power-of-two macro depth, so
// where it takes less macro area we cut every entry in two halves and keep them in three RAMs of
// two buffers' depth: buffer b has its first half in RAM b and its second half in the upper rows
// of RAM b+1 (mod 3). An entry then takes one row in each of two RAMs, and every RAM is full.
// Otherwise one RAM holds the whole entry. Reads and writes arrive a cycle ahead, and each RAM
// (tme_fme_patch_ram) registers them in the cycle of its macro access.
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
  localparam int unsigned EntryWidth = Folded ? 2 * RamWidth : RamWidth;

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
  logic [Rams-1:0] ram_read;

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

    // The small build's RAMs are laid out as one block, which the layout finds by module name in a
    // netlist without parameters, so they take the module's defaults
    if (RamDepth == 128 && RamWidth == 1280 && Folded) begin : g_block
      tme_fme_patch_ram u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_enable),
          .wr_addr_i(wr_address),
          .wr_data_i(wr_data_i[EntryWidth-1:0]),
          .rd_en_i  (rd_enable),
          .rd_addr_i(rd_address),
          .rd_en_o  (ram_read[ram]),
          .rd_data_o(ram_data[ram])
      );
    end else begin : g_sized
      tme_fme_patch_ram #(
          .Depth (RamDepth),
          .Width (RamWidth),
          .Folded(Folded)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_enable),
          .wr_addr_i(wr_address),
          .wr_data_i(wr_data_i[EntryWidth-1:0]),
          .rd_en_i  (rd_enable),
          .rd_addr_i(rd_address),
          .rd_en_o  (ram_read[ram]),
          .rd_data_o(ram_data[ram])
      );
    end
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
        ram_read
    ) == 2 : ram_read == '0)
    else $error("tme_fme_patches: read of %0d RAMs rather than two", $countones(ram_read));
  end else begin : g_plain
    assign rd_data_o = ram_data;

    a_one_ram :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read[0] == read_q)
    else $error("tme_fme_patches: RAM read enable differs from the request");
  end

  // The macros leave a read of the entry written in the same cycle undefined
  a_no_read_of_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_q && read_q |-> write_addr_q != read_addr_q)
  else $error("tme_fme_patches: entry %0d read in the cycle it is written", read_addr_q);

endmodule
