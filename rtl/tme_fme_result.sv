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
    input logic refining_i,

    // Copied integer results
    input logic                         copy_valid_i,
    input logic                         copy_done_i,
    input logic       [PuIndexBits-1:0] copy_index_i,
    input pu_result_t                   copy_data_i,

    // Winners of a group's quarter step
    input  logic                           step_done_i,
    input  logic                           step_set_i,
    input  pu_result_t [1:0][GroupPus-1:0] best_i,
    input  group_ctx_t [2:0]               ctx_i,
    input  logic                           final_busy_i,
    input  logic                           final_start_i,
    output logic       [4:0]               out_group_o,
    output logic                           free_o,
    output logic       [1:0]               free_buffer_o,
    output logic                           done_o,

    // Banks and the read port
    input  logic                         write_bank_i,
    input  logic                         read_bank_i,
    input  logic                         read_en_i,
    input  logic       [PuIndexBits-1:0] res_addr_i,
    output pu_result_t                   res_o
);

  localparam int unsigned PusLane = Cfg.PusPerLane;

  // Write-out of each group after its quarter step. The splits are copied at the end of the step,
  // because the group's buffer can be freed then and the next group's words written into it
  // while we still write out.
  logic [4:0] out_group_q;
  logic [4:0] write_group_q;
  logic writing_q;
  logic [4:0] write_gp_q;
  pu_result_t [GroupPus-1:0] write_best_q;
  logic [GroupCus-1:0][2:0] write_split_q;
  group_id_t write_id;
  logic write_last;
  logic refined_wr_en;
  logic [PuIndexBits-1:0] refined_index;

  assign write_id = group_id(write_group_q);
  assign refined_wr_en = writing_q;
  assign write_last = writing_q && write_gp_q == group_pus(group_kind(write_id)) - 1'b1;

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
    refined_index = lane_index(Cfg, write_id, cu, pu, write_split_q[cu]);
  end

  // A group's buffer is freed when its quarter step is done, since every patch read of the step
  // lies behind the slots and the tracker by then. A group with a final pass keeps its buffer
  // until the pass has issued its last cycle.
  logic free;
  logic free_wait_q;
  logic [4:0] free_group_q;
  logic [4:0] free_group;

  assign free = (step_done_i || free_wait_q) && !final_busy_i && !final_start_i;
  assign free_group = free_wait_q ? free_group_q : out_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_group_q <= '0;
      write_group_q <= '0;
      writing_q <= 1'b0;
      write_gp_q <= '0;
      write_best_q <= '0;
      write_split_q <= '0;
      free_wait_q <= 1'b0;
      free_group_q <= '0;
    end else if (stop_i || !refining_i) begin
      out_group_q <= '0;
      writing_q   <= 1'b0;
      free_wait_q <= 1'b0;
    end else begin
      if (step_done_i) begin
        out_group_q <= out_group_q + 1'b1;
        write_group_q <= out_group_q;
        writing_q <= 1'b1;
        write_gp_q <= '0;
        write_best_q <= best_i[step_set_i];
        for (int cu = 0; cu < GroupCus; cu++) begin
          write_split_q[cu] <= ctx_i[group_buffer(out_group_q)][cu].split;
        end
      end else if (writing_q) begin
        write_gp_q <= write_gp_q + 1'b1;
        if (write_last) writing_q <= 1'b0;
      end
      if (step_done_i && !free) begin
        free_wait_q  <= 1'b1;
        free_group_q <= out_group_q;
      end else if (free) begin
        free_wait_q <= 1'b0;
      end
    end
  end

  // The CTU is done once the last group is written out and its buffer is freed
  assign done_o = out_group_q == 5'(Groups) && (write_last || !writing_q) && (free || !free_wait_q);

  // Result RAM, one bank per CTU buffer, so the read address reaches the macros without an
  // adder and the bank bit only picks the enables. The copy lands first and the refined winners
  // over it, because a group's quarter step ends hundreds of cycles after the copy.
  localparam int unsigned Banks = 2;
  localparam int unsigned BankAddrBits = $clog2(PusLane);

  // Writes are registered per bank, so each copy of the address, enable and data drives the
  // macros of one bank only
  logic [Banks-1:0] wr_en_q;
  logic [Banks-1:0][BankAddrBits-1:0] wr_addr_q;
  pu_result_t [Banks-1:0] wr_data_q;
  logic write_any;
  logic [PuIndexBits-1:0] write_index;
  pu_result_t write_word;

  assign write_any   = copy_valid_i || refined_wr_en;
  assign write_index = copy_valid_i ? copy_index_i : refined_index;
  assign write_word  = copy_valid_i ? copy_data_i : write_best_q[write_gp_q[3:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        wr_en_q[bank] <= write_any && write_bank_i == 1'(bank);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (write_any && write_bank_i == 1'(bank)) begin
        wr_addr_q[bank] <= BankAddrBits'(write_index);
        wr_data_q[bank] <= write_word;
      end
    end
  end

  pu_result_t [Banks-1:0] bank_word;
  logic read_bank_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    tme_ram_1r1w #(
        .Depth(PusLane),
        .Width($bits(pu_result_t))
    ) u_results (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q[bank]),
        .wr_addr_i(wr_addr_q[bank]),
        .wr_data_i(wr_data_q[bank]),
        .rd_en_i  (read_en_i && read_bank_i == 1'(bank)),
        .rd_addr_i(BankAddrBits'(res_addr_i)),
        .rd_data_o(bank_word[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_bank_q <= 1'b0;
    else if (read_en_i) read_bank_q <= read_bank_i;
  end

  assign res_o = bank_word[read_bank_q];

  // The bank address needs fewer bits than a PU index in the small build
  logic unused;
  assign unused = ^{res_addr_i, write_index};

  assign out_group_o = out_group_q;
  assign free_o = free;
  assign free_buffer_o = group_buffer(free_group);

  // Assertions
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_i |-> !writing_q && !free_wait_q)
  else $error("tme_fme_result: write-out overrun");

  a_copy_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refined_wr_en |-> copy_done_i)
  else $error("tme_fme_result: refined winner written before the copy ended");

endmodule
