// Command control of the H/V unit
//
// Commands from the sequencer are decoded here and broken into micro-ops, one a cycle. A reload
// issues its 32 rows as the source block arrives, a shift issues one micro-op, and a
// transposition walks the blocks of each new strip and allocates its V slots as it goes. The
// first CTU of a tile row transposes every strip of its search window that lies in the picture,
// and every other CTU the strip Side columns to its right.
module tme_hv_cmd
  import tme_pkg::*;
  import tme_hv_pkg::*;
#(
    parameter tme_cfg_t    Cfg   = TmeCfgSmall,
    parameter int unsigned Lane  = 0,
    parameter type         uop_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       job_start_i,
    input logic                       abort_i,
    input logic [CtuColCountBits-1:0] ctu_cols_i,
    input logic [     CtuColBits-1:0] tile_first_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  arr_cmd_t cmd_i,

    output logic [CtuColBits-1:0] find_ctu_x_o,
    output logic [CtuRowBits-1:0] find_ctu_y_o,
    input  logic                  find_ready_i,
    input  logic                  find_buffer_i,
    output logic                  release_o,

    output logic                          v_alloc_o,
    output logic [        CtuColBits-1:0] v_alloc_strip_o,
    output logic [        CtuRowBits-1:0] v_alloc_ctu_y_o,
    input  logic [$clog2(Cfg.VSlots)-1:0] v_alloc_slot_i,

    input  logic pipe_busy_i,
    output logic issue_valid_o,
    output uop_t issue_o
);

  localparam int unsigned Dim = QuarterSize;
  localparam int unsigned Passes = Cfg.SadPasses;
  localparam int unsigned Side = Cfg.RangeX / StripCols;
  localparam int unsigned BlocksPerStrip = 2 * h_rows(Cfg) / Dim;
  localparam int unsigned VSlotBits = $clog2(Cfg.VSlots);

  typedef enum logic [2:0] {
    StIdle,
    StReload,
    StEval,
    StHold,
    StTranspose,
    StDrain
  } state_e;

  // Command state
  state_e state_q;
  coord_t pos_x_q;
  coord_t pos_y_q;
  logic decimate_q;
  unit_e unit_q;
  logic [CtuColBits-1:0] ctu_x_q;
  logic [CtuRowBits-1:0] ctu_y_q;
  logic buffer_q;
  logic eval_q;
  cand_tag_t tag_q;
  logic [5:0] row_q;
  coord_t reload_y_q;
  logic [1:0] hold_q;

  logic [CtuColBits-1:0] tr_strip_q;
  logic [2:0] tr_count_q;
  logic [3:0] tr_block_q;
  logic [4:0] tr_cycle_q;
  logic tr_odd_q;
  logic tr_flush_q;
  logic [VSlotBits-1:0] tr_slot_q;
  logic tr_out_q;
  logic [VSlotBits-1:0] tr_out_slot_q;
  logic [3:0] tr_out_block_q;

  logic accept;

  assign cmd_ready_o = state_q == StIdle;
  assign accept = cmd_valid_i && cmd_ready_o;

  // Command decode
  logic cmd_decimate;
  logic [2:0] cmd_move;
  coord_t cmd_origin_x;
  coord_t cmd_origin_y;
  logic cmd_qx;
  logic cmd_qy;
  logic [CtuColBits-1:0] tr_first;
  logic [2:0] tr_count;

  localparam int unsigned SpanBits = CtuColBits + 2;

  logic [SpanBits-1:0] tr_low;
  logic [SpanBits-1:0] tr_high;
  logic [SpanBits-1:0] tr_last;
  logic [SpanBits-1:0] tr_start;
  logic [SpanBits-1:0] tr_end;

  always_comb begin
    cmd_qx = cmd_i.tag.unit == UnitQ1 || cmd_i.tag.unit == UnitQ3;
    cmd_qy = cmd_i.tag.unit == UnitQ2 || cmd_i.tag.unit == UnitQ3;
    cmd_origin_x = coord_t'({cmd_i.ctu_x, cmd_qx, 5'd0}) + coord_t'(cmd_i.tag.mv.x);
    cmd_origin_y = coord_t'({cmd_i.ctu_y, cmd_qy, 5'd0}) + coord_t'(cmd_i.tag.mv.y);
    cmd_decimate = (cmd_i.op == ArrReload) ? cmd_i.tag.unit == UnitD : decimate_q;
    case ({
      cmd_decimate, cmd_i.two
    })
      2'b00: cmd_move = 3'd1;
      2'b01, 2'b10: cmd_move = 3'd2;
      default: cmd_move = 3'd4;
    endcase

    tr_last = SpanBits'(ctu_cols_i) - 1'b1;
    tr_low = (cmd_i.ctu_x == tile_first_i) ? SpanBits'(cmd_i.ctu_x) - SpanBits'(Side) :
        SpanBits'(cmd_i.ctu_x) + SpanBits'(Side);
    tr_high = SpanBits'(cmd_i.ctu_x) + SpanBits'(Side);
    tr_start = tr_low[SpanBits-1] ? '0 : tr_low;
    tr_end = (tr_high > tr_last) ? tr_last : tr_high;
    tr_first = CtuColBits'(tr_start);
    tr_count = (tr_start <= tr_end) ? 3'(tr_end - tr_start + 1'b1) : 3'd0;
  end

  // Position after a shift, and the new rows or columns
  coord_t shift_x;
  coord_t shift_y;
  coord_t step;
  coord_t span;

  assign step = decimate_q ? coord_t'(2) : coord_t'(1);
  assign span = decimate_q ? coord_t'(2 * Dim) : coord_t'(Dim);

  always_comb begin
    shift_x = pos_x_q;
    shift_y = pos_y_q;
    case (cmd_i.dir)
      DirDown:  shift_y = pos_y_q + coord_t'(cmd_move);
      DirRight: shift_x = pos_x_q + coord_t'(cmd_move);
      default:  shift_x = pos_x_q - coord_t'(cmd_move);
    endcase
  end

  // Micro-op issue_o
  assign find_ctu_x_o = (state_q == StIdle) ? cmd_i.ctu_x : ctu_x_q;
  assign find_ctu_y_o = (state_q == StIdle) ? cmd_i.ctu_y : ctu_y_q;

  always_comb begin
    issue_o = '0;
    issue_valid_o = 1'b0;
    issue_o.decimate = decimate_q;
    issue_o.ctu_y = ctu_y_q;
    issue_o.tag = tag_q;
    issue_o.load_buffer = buffer_q;
    issue_o.load_half = unit_q == UnitQ1 || unit_q == UnitQ3;
    v_alloc_o = 1'b0;
    v_alloc_strip_o = tr_strip_q;

    case (state_q)
      StIdle: begin
        if (accept) begin
          case (cmd_i.op)
            ArrReload: begin
              issue_valid_o = find_ready_i;
              issue_o.kind = UopDown;
              issue_o.decimate = cmd_decimate;
              issue_o.x = cmd_origin_x;
              issue_o.y = cmd_origin_y;
              issue_o.ctu_y = cmd_i.ctu_y;
              issue_o.tag = cmd_i.tag;
              issue_o.load = 1'b1;
              issue_o.load_buffer = find_buffer_i;
              issue_o.load_half = cmd_qx;
              issue_o.load_row = cmd_decimate ? 6'd0 : {cmd_qy, 5'd0};
            end
            ArrShift: begin
              issue_valid_o = 1'b1;
              issue_o.two   = cmd_i.two;
              issue_o.eval  = cmd_i.eval;
              issue_o.tag   = cmd_i.tag;
              case (cmd_i.dir)
                DirDown: begin
                  issue_o.kind = UopDown;
                  issue_o.x = pos_x_q;
                  issue_o.y = pos_y_q + span;
                  issue_o.y_b = pos_y_q + span + step;
                end
                DirRight: begin
                  issue_o.kind = UopRight;
                  issue_o.x = pos_x_q + span;
                  issue_o.x_b = pos_x_q + span + step;
                  issue_o.y = pos_y_q;
                end
                default: begin
                  issue_o.kind = UopLeft;
                  issue_o.x = shift_x;
                  issue_o.x_b = shift_x + step;
                  issue_o.y = pos_y_q;
                end
              endcase
            end
            ArrTranspose: begin
              v_alloc_o = tr_count != '0;
              v_alloc_strip_o = tr_first;
            end
            default: ;
          endcase
        end
      end

      StReload: begin
        issue_valid_o = row_q != '0 || find_ready_i;
        issue_o.kind = UopDown;
        issue_o.x = pos_x_q;
        issue_o.y = reload_y_q;
        issue_o.load = 1'b1;
        issue_o.load_buffer = (row_q == '0) ? find_buffer_i : buffer_q;
        issue_o.load_row = decimate_q ? row_q : {unit_q == UnitQ2 || unit_q == UnitQ3, row_q[4:0]};
      end

      StEval: begin
        issue_valid_o = 1'b1;
        issue_o.kind  = UopHold;
        issue_o.eval  = 1'b1;
      end

      StTranspose: begin
        issue_valid_o = 1'b1;
        issue_o.kind = tr_odd_q ? UopTrLeft : UopTrUp;
        issue_o.decimate = 1'b0;
        issue_o.y = coord_t'({ctu_y_q, 6'd0}) - coord_t'(Cfg.RangeY) +
            coord_t'({tr_block_q[3:1], tr_cycle_q});
        issue_o.tr_in = !tr_flush_q;
        issue_o.tr_strip = tr_strip_q;
        issue_o.tr_half = tr_block_q[0];
        issue_o.out = tr_out_q;
        issue_o.out_slot = tr_out_slot_q;
        issue_o.out_col = tr_cycle_q;
        issue_o.out_block = tr_out_block_q;
        if (tr_cycle_q == 5'd31 && !tr_flush_q && tr_block_q == 4'(BlocksPerStrip - 1) &&
            tr_count_q != 3'd1) begin
          v_alloc_o = 1'b1;
          v_alloc_strip_o = tr_strip_q + 1'b1;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      pos_x_q <= '0;
      pos_y_q <= '0;
      decimate_q <= 1'b0;
      unit_q <= UnitD;
      ctu_x_q <= '0;
      ctu_y_q <= '0;
      buffer_q <= 1'b0;
      eval_q <= 1'b0;
      tag_q <= '0;
      row_q <= '0;
      reload_y_q <= '0;
      hold_q <= '0;
      tr_strip_q <= '0;
      tr_count_q <= '0;
      tr_block_q <= '0;
      tr_cycle_q <= '0;
      tr_odd_q <= 1'b0;
      tr_flush_q <= 1'b0;
      tr_slot_q <= '0;
      tr_out_q <= 1'b0;
      tr_out_slot_q <= '0;
      tr_out_block_q <= '0;
    end else if (job_start_i || abort_i) begin
      state_q <= StIdle;
      hold_q  <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (accept) begin
            case (cmd_i.op)
              ArrReload: begin
                state_q <= StReload;
                pos_x_q <= cmd_origin_x;
                pos_y_q <= cmd_origin_y;
                reload_y_q <= cmd_origin_y + (cmd_decimate ? coord_t'(2) : coord_t'(1));
                decimate_q <= cmd_decimate;
                unit_q <= cmd_i.tag.unit;
                ctu_x_q <= cmd_i.ctu_x;
                ctu_y_q <= cmd_i.ctu_y;
                buffer_q <= find_buffer_i;
                eval_q <= cmd_i.eval;
                tag_q <= cmd_i.tag;
                row_q <= find_ready_i ? 6'd1 : 6'd0;
                if (!find_ready_i) reload_y_q <= cmd_origin_y;
              end
              ArrShift: begin
                pos_x_q <= shift_x;
                pos_y_q <= shift_y;
                if (cmd_i.eval && Passes > 1) begin
                  state_q <= StHold;
                  hold_q  <= 2'(Passes - 1);
                end
              end
              ArrTranspose: begin
                ctu_x_q <= cmd_i.ctu_x;
                ctu_y_q <= cmd_i.ctu_y;
                if (tr_count != '0) begin
                  state_q <= StTranspose;
                  tr_strip_q <= tr_first;
                  tr_count_q <= tr_count;
                  tr_block_q <= '0;
                  tr_cycle_q <= '0;
                  tr_odd_q <= 1'b0;
                  tr_flush_q <= 1'b0;
                  tr_slot_q <= v_alloc_slot_i;
                  tr_out_q <= 1'b0;
                end
              end
              default: ;
            endcase
          end
        end

        StReload: begin
          if (issue_valid_o) begin
            row_q <= row_q + 1'b1;
            if (row_q == '0) buffer_q <= find_buffer_i;
            reload_y_q <= reload_y_q + step;
            if (row_q == 6'(Dim - 1)) state_q <= eval_q ? StEval : StIdle;
          end
        end

        StEval: begin
          if (Passes > 1) begin
            state_q <= StHold;
            hold_q  <= 2'(Passes - 1);
          end else begin
            state_q <= StIdle;
          end
        end

        StHold: begin
          hold_q <= hold_q - 1'b1;
          if (hold_q == 2'd1) state_q <= StIdle;
        end

        StTranspose: begin
          tr_cycle_q <= tr_cycle_q + 1'b1;
          if (tr_cycle_q == 5'd31) begin
            tr_odd_q <= !tr_odd_q;
            tr_out_q <= 1'b1;
            tr_out_slot_q <= tr_slot_q;
            tr_out_block_q <= tr_block_q;
            if (tr_flush_q) begin
              state_q <= StDrain;
            end else if (tr_block_q == 4'(BlocksPerStrip - 1)) begin
              tr_block_q <= '0;
              if (tr_count_q == 3'd1) begin
                tr_flush_q <= 1'b1;
              end else begin
                tr_count_q <= tr_count_q - 1'b1;
                tr_strip_q <= tr_strip_q + 1'b1;
                tr_slot_q  <= v_alloc_slot_i;
              end
            end else begin
              tr_block_q <= tr_block_q + 1'b1;
            end
          end
        end

        StDrain: begin
          if (!pipe_busy_i) state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign release_o = accept && cmd_i.op == ArrRelease;
  assign v_alloc_ctu_y_o = cmd_ready_o ? cmd_i.ctu_y : ctu_y_q;

  // Checks
  a_eval_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && cmd_i.op == ArrShift && cmd_i.eval |->
                   shift_x == cmd_origin_x && shift_y == cmd_origin_y &&
                   cmd_i.tag.unit == unit_q && cmd_i.ctu_x == ctu_x_q && cmd_i.ctu_y == ctu_y_q)
  else $error("tme_hv lane %0d: evaluated shift ends away from its candidate", Lane);

  a_shift_after_reload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && cmd_i.op == ArrShift |-> cmd_i.ctu_x == ctu_x_q &&
                   cmd_i.ctu_y == ctu_y_q)
  else $error("tme_hv lane %0d: shift of a CTU that was not reloaded", Lane);

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o && !job_start_i && !abort_i
                   |=> job_start_i || abort_i || cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("tme_hv lane %0d: command changed before it was taken", Lane);

endmodule
