// Lambda table and microcode store of the register block
//
// The lambda table is a flop array with one registered lookup per lane. The microcode sits in a
// one-port RAM shared by APB reads and writes and by the program fetch of validation, which takes
// the port only in cycles that APB leaves free. A bit per word records whether it was written
// since reset, so a word that was never written reads as zero without clearing the RAM.
module tme_regs_tables
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned StepWords = NumPrograms * StepsPerProgram * 2,
    localparam int unsigned StepAddrBits = $clog2(StepWords)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    lambda_write_i,
    input  logic [             5:0]                 lambda_write_index_i,
    input  logic [  LambdaBits-1:0]                 lambda_write_data_i,
    input  logic [             5:0]                 lambda_read_index_i,
    output logic [  LambdaBits-1:0]                 lambda_read_o,
    input  logic [   Cfg.Lanes-1:0][           5:0] lambda_qp_i,
    output logic [   Cfg.Lanes-1:0][LambdaBits-1:0] lambda_o,
    input  logic                                    step_read_i,
    input  logic [StepAddrBits-1:0]                 step_read_addr_i,
    input  logic                                    step_write_i,
    input  logic [StepAddrBits-1:0]                 step_write_addr_i,
    input  logic [            31:0]                 step_write_data_i,
    input  logic                                    fetch_valid_i,
    input  logic [StepAddrBits-1:0]                 fetch_addr_i,
    output logic                                    fetch_ready_o,
    output logic [            31:0]                 step_data_o
);

  localparam int unsigned Lanes = Cfg.Lanes;

  logic [NumQp-1:0][LambdaBits-1:0] lambda_q;
  logic [Lanes-1:0][5:0] lookup_qp;
  logic [StepWords-1:0] word_written_q;
  logic ram_en;
  logic [StepAddrBits-1:0] ram_addr;
  logic [31:0] ram_rdata;
  logic read_written_q;

  // Lambda table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_q <= '0;
    end else if (lambda_write_i) begin
      for (int q = 0; q < NumQp; q++) begin
        if (lambda_write_index_i == 6'(q)) lambda_q[q] <= lambda_write_data_i;
      end
    end
  end

  assign lambda_read_o = (lambda_read_index_i < 6'(NumQp)) ? lambda_q[lambda_read_index_i] : '0;

  // Lambda lookup, one cycle, QP clamped to 51
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lookup_qp[lane] = (lambda_qp_i[lane] > 6'(NumQp - 1)) ? 6'(NumQp - 1) : lambda_qp_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_o <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int q = 0; q < NumQp; q++) begin
          if (lookup_qp[lane] == 6'(q)) lambda_o[lane] <= lambda_q[q];
        end
      end
    end
  end

  // Microcode port
  assign fetch_ready_o = !step_read_i && !step_write_i;
  assign ram_en = step_read_i || step_write_i || fetch_valid_i;

  always_comb begin
    if (step_read_i) begin
      ram_addr = step_read_addr_i;
    end else if (step_write_i) begin
      ram_addr = step_write_addr_i;
    end else begin
      ram_addr = fetch_addr_i;
    end
  end

  tme_ram_sp #(
      .Depth(StepWords),
      .Width(32)
  ) u_step_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (step_write_i),
      .addr_i (ram_addr),
      .wdata_i(step_write_data_i),
      .rdata_o(ram_rdata)
  );

  // Written bits of both read addresses are looked up side by side, and the APB decode only picks
  // one at the end. Decoding the read first and then looking up the multiplexed address missed the
  // clock from PADDR in the large build.
  logic step_read_written;
  logic fetch_read_written;

  assign step_read_written  = word_written_q[step_read_addr_i];
  assign fetch_read_written = word_written_q[fetch_addr_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_written_q <= '0;
      read_written_q <= 1'b0;
    end else begin
      if (step_write_i) word_written_q[step_write_addr_i] <= 1'b1;
      if (step_read_i) begin
        read_written_q <= step_read_written;
      end else if (fetch_valid_i && !step_write_i) begin
        read_written_q <= fetch_read_written;
      end
    end
  end

  assign step_data_o = read_written_q ? ram_rdata : '0;

  // Assertions
  a_ram_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_read_i && step_write_i))
  else $error("tme_regs_tables: microcode RAM read and write in one cycle");

  a_lambda_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lambda_write_i |-> 32'(lambda_write_index_i) < NumQp)
  else $error("tme_regs_tables: lambda write past the table");

endmodule
