// Walk of the lane's PU order during the copy, choice of each CU's split and the table of the
// integer MVs that refinement and the final pass load their patches from
module tme_fme_table
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    input logic amp_i,
    input logic keep_i,

    // Copied results in PU order
    input logic       start_i,
    input logic       valid_i,
    input pu_result_t res_i,
    input logic       done_i,

    // Words of one group
    input  logic            rd_en_i,
    input  group_id_t       rd_id_i,
    input  logic      [3:0] rd_cu_i,
    output cu_entry_t       rd_data_o,
    output logic            known_o
);

  localparam int unsigned Shapes = Cfg.Amp ? 13 : 5;
  localparam int unsigned TableDepth = 4 * 128 + 2 * GroupCus;
  localparam int unsigned TableAddrBits = $clog2(TableDepth);

  function automatic logic [TableAddrBits-1:0] table_addr(group_id_t id, logic [3:0] cu);
    return TableAddrBits'({id.quarter, id.sub, cu});
  endfunction

  // Copied results are registered first, since they come straight from the RAM of tme_mvp
  logic copy_valid_q;
  pu_result_t copy_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= valid_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) copy_res_q <= res_i;
  end

  // Walk of the PU order while copying
  logic [2:0] walk_unit_q;
  logic [1:0] walk_level_q;
  logic [3:0] walk_cu_q;
  logic [3:0] walk_shape_q;
  logic walk_last_shape;
  logic walk_last_cu;
  logic walk_last_level;

  assign walk_last_shape = (walk_level_q == 2'd2) || walk_shape_q == 4'(Shapes - 1);
  assign walk_last_cu = (walk_level_q == 2'd0) || (walk_level_q == 2'd1 && walk_cu_q == 4'd3) ||
      walk_cu_q == 4'd15;
  assign walk_last_level = (walk_unit_q == 3'd0) || walk_level_q == 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_unit_q  <= '0;
      walk_level_q <= '0;
      walk_cu_q    <= '0;
      walk_shape_q <= '0;
    end else if (start_i) begin
      walk_unit_q  <= '0;
      walk_level_q <= '0;
      walk_cu_q    <= '0;
      walk_shape_q <= '0;
    end else if (copy_valid_q) begin
      if (!walk_last_shape) begin
        walk_shape_q <= walk_shape_q + 1'b1;
      end else begin
        walk_shape_q <= '0;
        if (!walk_last_cu) begin
          walk_cu_q <= walk_cu_q + 1'b1;
        end else begin
          walk_cu_q <= '0;
          if (!walk_last_level) begin
            walk_level_q <= walk_level_q + 1'b1;
          end else begin
            walk_level_q <= '0;
            walk_unit_q  <= walk_unit_q + 1'b1;
          end
        end
      end
    end
  end

  // Split choice: least summed integer cost, ties to the lower split
  imv_t copy_mv;
  group_id_t walk_id;
  logic [2:0] splits;
  logic [2:0] pair;
  logic [CostBits-1:0] first_cost_q;
  imv_t first_mv_q;
  logic [CostBits:0] least_q;
  cu_entry_t chosen_q;
  cu_entry_t chosen;
  logic [CostBits:0] least;

  assign copy_mv.x = ImvBits'(copy_res_q.mv.x >>> 2);
  assign copy_mv.y = ImvBits'(copy_res_q.mv.y >>> 2);
  assign walk_id = '{
          quarter: (walk_unit_q == 3'd0) ? 3'd4 : walk_unit_q - 1'b1,
          sub: {walk_level_q, 1'b0}
      };
  assign splits = (Cfg.Amp && amp_i) ? 3'd6 : 3'd2;
  assign pair = 3'((walk_shape_q - 4'd1) >> 1);

  logic [CostBits:0] pair_sum;

  assign pair_sum = (CostBits + 1)'(first_cost_q) + (CostBits + 1)'(copy_res_q.cost);

  always_comb begin
    chosen = chosen_q;
    least  = least_q;
    if (walk_shape_q != 4'd0 && !walk_shape_q[0] && pair < splits) begin
      if (pair == 3'd0 || pair_sum < least_q) begin
        least  = pair_sum;
        chosen = '{split: pair, mv0: first_mv_q, mv1: copy_mv};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cost_q <= '0;
      first_mv_q <= '0;
      least_q <= '0;
      chosen_q <= '0;
    end else if (copy_valid_q) begin
      if (walk_shape_q[0]) begin
        first_cost_q <= copy_res_q.cost;
        first_mv_q   <= copy_mv;
      end
      least_q  <= least;
      chosen_q <= chosen;
    end
  end

  // Table of the integer MVs of the PUs to refine, one word per CU of a group
  logic table_wr_en;
  logic [TableAddrBits-1:0] table_wr_addr;
  cu_entry_t table_wr_data;

  always_comb begin
    table_wr_en   = 1'b0;
    table_wr_addr = table_addr(walk_id, walk_cu_q);
    table_wr_data = '{split: 3'd0, mv0: copy_mv, mv1: '0};
    if (copy_valid_q && keep_i) begin
      if (walk_shape_q == 4'd0) begin
        table_wr_en = 1'b1;
      end else if (walk_level_q != 2'd2 && walk_shape_q == 4'(Shapes - 1)) begin
        table_wr_en = 1'b1;
        table_wr_addr =
            table_addr('{quarter: walk_id.quarter, sub: {walk_level_q, 1'b1}}, walk_cu_q);
        table_wr_data = chosen;
      end
    end
  end

  tme_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(cu_entry_t))
  ) u_table (
      .clk_i    (clk_i),
      .wr_en_i  (table_wr_en),
      .wr_addr_i(table_wr_addr),
      .wr_data_i(table_wr_data),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(table_addr(rd_id_i, rd_cu_i)),
      .rd_data_o(rd_data_o)
  );

  // A group's words are written once the copy has passed its last CU
  always_comb begin
    logic [2:0] unit;
    unit = (rd_id_i.quarter == 3'd4) ? 3'd0 : rd_id_i.quarter + 1'b1;
    known_o = done_i || walk_unit_q > unit ||
        (walk_unit_q == unit && unit != 3'd0 && walk_level_q > rd_id_i.sub[2:1]);
  end

  logic unused;
  assign unused = ^{copy_res_q.sad, copy_res_q.satd, copy_res_q.refined, copy_res_q.satd_valid};

endmodule
