// Behavioural model of a one-port fakeram7 macro, for simulation only
module tme_macro_sp_model #(
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Width    = 32,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];

  // The output holds while the macro is idle and is unknown after a write, so a design that reads
  // it at the wrong time sees x.
  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      memory_q[addr_i] <= wdata_i;
      rdata_o <= 'x;
    end else if (ce_i) begin
      rdata_o <= memory_q[addr_i];
    end
  end

endmodule
