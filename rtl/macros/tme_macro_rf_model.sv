// Behavioural model of a 1R1W fakeregfile macro with write mask, for simulation only
module tme_macro_rf_model #(
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Width    = 64,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                wr_clk_i,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i,
    input  logic [   Width-1:0] wr_mask_i,
    input  logic                rd_clk_i,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o
);

  logic [Width-1:0] memory_q[Depth];

  // A mask bit of one writes its data bit
  always_ff @(posedge wr_clk_i) begin
    if (wr_en_i) begin
      memory_q[wr_addr_i] <= (memory_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  // A read of the address being written returns x, as the macro leaves it undefined. The check
  // assumes that both ports share one clock, as they do in this design.
  always_ff @(posedge rd_clk_i) begin
    if (rd_en_i && wr_en_i && rd_addr_i == wr_addr_i) begin
      rd_data_o <= 'x;
    end else if (rd_en_i) begin
      rd_data_o <= memory_q[rd_addr_i];
    end
  end

endmodule
