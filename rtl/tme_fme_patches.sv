// Patch buffers of one refinement slot
//
// The buffers hold the entries of three groups, PerBuffer each, and a slot reads or writes one
// whole entry a cycle. Three buffers fill only three quarters of a power-of-two macro depth, so
// where it takes less macro area we cut every entry in two halves and keep them in three RAMs of
// two buffers' depth: buffer b has its first half in RAM b and its second half in the upper rows
// of RAM b+1 (mod 3). An entry then takes one row in each of two RAMs, and every RAM is full.
module tme_fme_patches
  import tme_ram_pkg::*;
#(
    parameter  int unsigned PerBuffer = 16,
    parameter  int unsigned Width     = 32,
    localparam int unsigned Depth     = 3 * PerBuffer,
    localparam int unsigned AddrBits  = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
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

  logic [1:0] wr_buffer;
  logic [1:0] rd_buffer;

  assign wr_buffer = wr_addr_i[AddrBits-1-:2];
  assign rd_buffer = rd_addr_i[AddrBits-1-:2];

  if (Folded) begin : g_folded
    logic [IndexBits-1:0] wr_index;
    logic [IndexBits-1:0] rd_index;
    logic [1:0] read_buffer_q;
    logic [2:0][HalfWidth-1:0] half_data;

    assign wr_index = wr_addr_i[IndexBits-1:0];
    assign rd_index = rd_addr_i[IndexBits-1:0];

    for (genvar ram = 0; ram < 3; ram++) begin : g_ram
      localparam logic [1:0] Lower = 2'(ram);
      localparam logic [1:0] Upper = 2'((ram + 2) % 3);

      logic wr_upper;
      logic rd_upper;
      logic wr_enable;
      logic rd_enable;
      logic [IndexBits:0] wr_ram_addr;
      logic [IndexBits:0] rd_ram_addr;

      assign wr_upper = wr_buffer == Upper;
      assign rd_upper = rd_buffer == Upper;
      assign wr_enable = wr_en_i && (wr_buffer == Lower || wr_upper);
      assign rd_enable = rd_en_i && (rd_buffer == Lower || rd_upper);

      // Each RAM takes its address through its own enable gate, so an address flop of the
      // loader or the issue drives three gates rather than all 60 macros of the slot. Synthesis
      // left that shared net unbuffered and about 300 ps short.
      assign wr_ram_addr = {wr_upper, wr_index} & {(IndexBits + 1) {wr_enable}};
      assign rd_ram_addr = {rd_upper, rd_index} & {(IndexBits + 1) {rd_enable}};

      tme_ram_1r1w #(
          .Depth(2 * PerBuffer),
          .Width(HalfWidth)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (wr_enable),
          .wr_addr_i(wr_ram_addr),
          .wr_data_i(wr_upper ? wr_data_i[Width-1:HalfWidth] : wr_data_i[HalfWidth-1:0]),
          .rd_en_i  (rd_enable),
          .rd_addr_i(rd_ram_addr),
          .rd_data_o(half_data[ram])
      );
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) read_buffer_q <= rd_buffer;
    end

    // Halves back in order
    always_comb begin
      case (read_buffer_q)
        2'd0: rd_data_o = {half_data[1], half_data[0]};
        2'd1: rd_data_o = {half_data[2], half_data[1]};
        default: rd_data_o = {half_data[0], half_data[2]};
      endcase
    end

  end else begin : g_plain
    tme_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end

  // Checks
  a_write_buffer :
  assert property (@(posedge clk_i) wr_en_i |-> wr_buffer != 2'd3)
  else $error("tme_fme_patches: write past the third buffer");

  a_read_buffer :
  assert property (@(posedge clk_i) rd_en_i |-> rd_buffer != 2'd3)
  else $error("tme_fme_patches: read past the third buffer");

endmodule
