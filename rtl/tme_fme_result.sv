// Write-out of the refined winners and the double-buffered result RAM that tme_out reads
module tme_fme_result
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,
    input logic start_i,
    input logic refining_i,

    // Copied integer results
    input logic                         copy_valid_i,
    input logic       [PuIndexBits-1:0] copy_index_i,
    input pu_result_t                   copy_data_i,

    // Winners of a group's quarter step
    input  logic                           step_done_i,
    input  logic                           step_set_i,
    input  pu_result_t [1:0][GroupPus-1:0] best_i,
    input  group_ctx_t [2:0]               ctx_i,
    input  logic                           final_busy_i,
    output logic       [4:0]               out_group_o,
    output logic                           write_free_o,
    output logic                           done_o,

    // Banks and the read port
    input  logic                         write_bank_i,
    input  logic                         read_bank_i,
    input  logic                         read_en_i,
    input  logic       [PuIndexBits-1:0] res_addr_i,
    output pu_result_t                   res_o
);

  localparam int unsigned PusLane = Cfg.PusPerLane;
  localparam int unsigned ResultDepth = 2 * PusLane;
  localparam int unsigned ResultAddrBits = $clog2(ResultDepth);
  localparam int unsigned FlagBits = $clog2(PusLane);
  localparam int unsigned LastGroup = Groups - 1;

  logic write_free;

  // Write-out of each group after its quarter step
  logic [4:0] out_group_q;
  logic writing_q;
  logic [4:0] write_gp_q;
  pu_result_t [GroupPus-1:0] write_best_q;
  group_id_t write_id;
  logic [1:0] write_buffer;
  logic refined_wr_en;
  logic [PuIndexBits-1:0] refined_index;

  assign write_id = group_id(out_group_q);
  assign write_buffer = group_buffer(out_group_q);

  always_comb begin
    logic [3:0] cu;
    logic pu;
    if (is_split(group_kind(write_id))) begin
      cu = {1'b0, write_gp_q[3:1]};
      pu = write_gp_q[0];
    end else begin
      cu = write_gp_q[3:0];
      pu = 1'b0;
    end
    refined_index = lane_index(Cfg, write_id, cu, pu, ctx_i[write_buffer][cu].split);
  end

  // A group's buffer is freed after its last winner is written and its final pass is issued
  logic write_last;
  logic free_wait_q;

  assign refined_wr_en = writing_q;
  assign write_last = writing_q && write_gp_q == group_pus(group_kind(write_id)) - 1'b1;
  assign write_free = (write_last || free_wait_q) && !final_busy_i;
  assign done_o = write_free && out_group_q == 5'(LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_group_q <= '0;
      writing_q <= 1'b0;
      write_gp_q <= '0;
      write_best_q <= '0;
      free_wait_q <= 1'b0;
    end else if (stop_i || !refining_i) begin
      out_group_q <= '0;
      writing_q   <= 1'b0;
      free_wait_q <= 1'b0;
    end else begin
      if (step_done_i) begin
        writing_q <= 1'b1;
        write_gp_q <= '0;
        write_best_q <= best_i[step_set_i];
      end else if (writing_q) begin
        write_gp_q <= write_gp_q + 1'b1;
        if (write_last) writing_q <= 1'b0;
      end
      if (write_last && final_busy_i) free_wait_q <= 1'b1;
      if (write_free) begin
        free_wait_q <= 1'b0;
        out_group_q <= out_group_q + 1'b1;
      end
    end
  end

  // Result RAM: copied results, then the refined ones over them
  logic [ResultAddrBits-1:0] result_wr_addr;
  logic [ResultAddrBits-1:0] result_rd_addr;

  // The copy and the refined winners land in separate RAMs, so both can write in one cycle. A
  // flag per PU and bank picks the refined word on the read.
  logic [1:0][PusLane-1:0] refined_flag_q;
  logic read_refined_q;
  pu_result_t copied_word;
  pu_result_t refined_word;

  assign result_wr_addr = ResultAddrBits'(32'(copy_index_i) + (write_bank_i ? PusLane : 0));
  assign result_rd_addr = ResultAddrBits'(32'(res_addr_i) + (read_bank_i ? PusLane : 0));

  tme_ram_1r1w #(
      .Depth(ResultDepth),
      .Width($bits(pu_result_t))
  ) u_copied (
      .clk_i    (clk_i),
      .wr_en_i  (copy_valid_i),
      .wr_addr_i(result_wr_addr),
      .wr_data_i(copy_data_i),
      .rd_en_i  (read_en_i),
      .rd_addr_i(result_rd_addr),
      .rd_data_o(copied_word)
  );

  // We register the refined write, because the index decode and word select would otherwise
  // share a cycle with the fan-out to every macro of the RAM. The CTU is offered at least two
  // cycles after the last write, so the word has landed before tme_out reads it.
  logic refined_wr_en_q;
  logic [ResultAddrBits-1:0] refined_wr_addr_q;
  pu_result_t refined_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refined_wr_en_q <= 1'b0;
    end else begin
      refined_wr_en_q <= refined_wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refined_wr_en) begin
      refined_wr_addr_q <= ResultAddrBits'(32'(refined_index) + (write_bank_i ? PusLane : 0));
      refined_wr_data_q <= write_best_q[write_gp_q[3:0]];
    end
  end

  tme_ram_1r1w #(
      .Depth(ResultDepth),
      .Width($bits(pu_result_t))
  ) u_refined (
      .clk_i    (clk_i),
      .wr_en_i  (refined_wr_en_q),
      .wr_addr_i(refined_wr_addr_q),
      .wr_data_i(refined_wr_data_q),
      .rd_en_i  (read_en_i),
      .rd_addr_i(result_rd_addr),
      .rd_data_o(refined_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refined_flag_q <= '0;
      read_refined_q <= 1'b0;
    end else begin
      read_refined_q <= refined_flag_q[read_bank_i][FlagBits'(res_addr_i)];
      if (start_i) refined_flag_q[write_bank_i] <= '0;
      if (refined_wr_en) refined_flag_q[write_bank_i][FlagBits'(refined_index)] <= 1'b1;
    end
  end

  assign res_o = read_refined_q ? refined_word : copied_word;

  assign out_group_o = out_group_q;
  assign write_free_o = write_free;

  // Assertions
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_i |-> !writing_q && !free_wait_q)
  else $error("tme_fme_result: write-out overrun");

endmodule
