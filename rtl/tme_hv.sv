// H/V unit of one lane. Strip rows are truncated into the H ring and source
// rows into a double buffer, and the sequencer's commands move a 32x32
// reference array over them: a reload takes 32 rows from H, a move down takes
// rows from H and a move sideways takes columns from the V ring. Every command
// becomes micro-ops, one per cycle, that run through a fixed pipeline of
// address, RAM and extraction stages to the array, so a shift costs one cycle
// whatever its latency. Transposition pushes H rows of a strip through the
// same array and writes the columns that fall out into V.
module tme_hv
  import tme_pkg::*;
#(
    parameter tme_cfg_t    Cfg  = TmeCfgSmall,
    parameter int unsigned Lane = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t job_i,
    input logic job_start_i,
    input logic abort_i,

    input logic     beat_valid_i,
    input hv_beat_t beat_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  arr_cmd_t cmd_i,

    output logic                                                      sad_valid_o,
    output logic      [           1:0]                                sad_pass_o,
    output cand_tag_t                                                 sad_tag_o,
    output logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_ref_o,
    output logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_src_o
);

  localparam int unsigned Dim = QuarterSize;
  localparam int unsigned Passes = Cfg.SadPasses;
  localparam int unsigned Side = Cfg.RangeX / StripCols;
  localparam int unsigned BlocksPerStrip = 2 * h_rows(Cfg) / Dim;
  localparam int unsigned HSlotBits = $clog2(Cfg.HSlots);
  localparam int unsigned VSlotBits = $clog2(Cfg.VSlots);
  localparam int unsigned CoordBits = 14;

  typedef logic signed [CoordBits-1:0] coord_t;
  typedef logic [Dim-1:0][TruncBits-1:0] line_t;

  typedef enum logic [2:0] {
    UopHold,
    UopDown,
    UopRight,
    UopLeft,
    UopTrUp,
    UopTrLeft
  } uop_kind_e;

  // One cycle of array work. Down reads rows y and y_b of H at window column
  // x. Right and Left read columns x and x_b of V at window row y. The
  // transposition kinds read row y of strip tr_strip and write the line that
  // leaves the array as column out_col of block out_block.
  typedef struct packed {
    uop_kind_e            kind;
    logic                 two;
    logic                 decimate;
    coord_t               x;
    coord_t               x_b;
    coord_t               y;
    coord_t               y_b;
    logic [5:0]           ctu_y;
    logic                 tr_in;
    logic [5:0]           tr_strip;
    logic                 tr_half;
    logic                 out;
    logic [VSlotBits-1:0] out_slot;
    logic [4:0]           out_col;
    logic [3:0]           out_block;
    logic                 eval;
    cand_tag_t            tag;
    logic                 load;
    logic                 load_buffer;
    logic                 load_half;
    logic [5:0]           load_row;
  } uop_t;

  typedef enum logic [2:0] {
    StIdle,
    StReload,
    StEval,
    StHold,
    StTranspose,
    StDrain
  } state_e;

  function automatic coord_t clamp(coord_t value, coord_t high);
    if (value < 0) return '0;
    if (value > high) return high;
    return value;
  endfunction

  function automatic logic [5:0] clamp_strip(logic signed [7:0] strip, logic [6:0] last);
    if (strip < 0) return '0;
    if (strip > signed'({1'b0, last})) return last[5:0];
    return strip[5:0];
  endfunction

  // Job geometry
  coord_t last_col;
  coord_t last_row;
  logic [6:0] last_strip;

  assign last_col   = coord_t'(job_i.width) - 1'b1;
  assign last_row   = coord_t'(job_i.height) - 1'b1;
  assign last_strip = job_i.ctu_cols - 1'b1;

  // Beat intake and stores
  logic src_valid;
  logic src_buffer;
  logic [5:0] src_row;
  logic src_last;
  logic [5:0] src_ctu_x;
  logic [5:0] src_ctu_y;
  logic [CtuSize-1:0][TruncBits-1:0] src_data;
  logic h_valid;
  logic [HSlotBits-1:0] h_slot;
  logic [7:0] h_row;
  logic [5:0] h_strip;
  logic [5:0] h_ctu_y;
  logic [StripCols-1:0][TruncBits-1:0] h_data;

  tme_hv_intake #(
      .Cfg(Cfg)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .width_i     (job_i.width),
      .bit10_i     (job_i.bit10),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .src_valid_o (src_valid),
      .src_buffer_o(src_buffer),
      .src_row_o   (src_row),
      .src_last_o  (src_last),
      .src_ctu_x_o (src_ctu_x),
      .src_ctu_y_o (src_ctu_y),
      .src_data_o  (src_data),
      .h_valid_o   (h_valid),
      .h_slot_o    (h_slot),
      .h_row_o     (h_row),
      .h_strip_o   (h_strip),
      .h_ctu_y_o   (h_ctu_y),
      .h_data_o    (h_data)
  );

  // Command state
  state_e state_q;
  coord_t pos_x_q;
  coord_t pos_y_q;
  logic decimate_q;
  unit_e unit_q;
  logic [5:0] ctu_x_q;
  logic [5:0] ctu_y_q;
  logic buffer_q;
  logic eval_q;
  cand_tag_t tag_q;
  logic [5:0] row_q;
  coord_t reload_y_q;
  logic [1:0] hold_q;

  logic [5:0] tr_strip_q;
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
  logic find_ready;
  logic find_buffer;
  logic [5:0] find_ctu_x;
  logic [5:0] find_ctu_y;
  logic pipe_busy;
  logic v_alloc;
  logic [VSlotBits-1:0] v_alloc_slot;
  logic [5:0] v_alloc_strip;

  assign cmd_ready_o = state_q == StIdle;
  assign accept = cmd_valid_i && cmd_ready_o;

  // Command decode
  logic cmd_decimate;
  logic [2:0] cmd_move;
  coord_t cmd_origin_x;
  coord_t cmd_origin_y;
  logic cmd_qx;
  logic cmd_qy;
  logic [5:0] tr_first;
  logic [2:0] tr_count;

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

    if (cmd_i.ctu_x == '0) begin
      tr_first = '0;
      tr_count = (job_i.ctu_cols > 7'(Side)) ? 3'(Side + 1) : 3'(job_i.ctu_cols);
    end else begin
      tr_first = cmd_i.ctu_x + 6'(Side);
      tr_count = (7'(cmd_i.ctu_x) + 7'(Side) < job_i.ctu_cols) ? 3'd1 : 3'd0;
    end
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

  // Micro-op issue
  uop_t issue;
  logic issue_valid;

  assign find_ctu_x = (state_q == StIdle) ? cmd_i.ctu_x : ctu_x_q;
  assign find_ctu_y = (state_q == StIdle) ? cmd_i.ctu_y : ctu_y_q;

  always_comb begin
    issue = '0;
    issue_valid = 1'b0;
    issue.decimate = decimate_q;
    issue.ctu_y = ctu_y_q;
    issue.tag = tag_q;
    issue.load_buffer = buffer_q;
    issue.load_half = unit_q == UnitQ1 || unit_q == UnitQ3;
    v_alloc = 1'b0;
    v_alloc_strip = tr_strip_q;

    case (state_q)
      StIdle: begin
        if (accept) begin
          case (cmd_i.op)
            ArrReload: begin
              issue_valid = find_ready;
              issue.kind = UopDown;
              issue.decimate = cmd_decimate;
              issue.x = cmd_origin_x;
              issue.y = cmd_origin_y;
              issue.ctu_y = cmd_i.ctu_y;
              issue.tag = cmd_i.tag;
              issue.load = 1'b1;
              issue.load_buffer = find_buffer;
              issue.load_half = cmd_qx;
              issue.load_row = cmd_decimate ? 6'd0 : {cmd_qy, 5'd0};
            end
            ArrShift: begin
              issue_valid = 1'b1;
              issue.two   = cmd_i.two;
              issue.eval  = cmd_i.eval;
              issue.tag   = cmd_i.tag;
              case (cmd_i.dir)
                DirDown: begin
                  issue.kind = UopDown;
                  issue.x = pos_x_q;
                  issue.y = pos_y_q + span;
                  issue.y_b = pos_y_q + span + step;
                end
                DirRight: begin
                  issue.kind = UopRight;
                  issue.x = pos_x_q + span;
                  issue.x_b = pos_x_q + span + step;
                  issue.y = pos_y_q;
                end
                default: begin
                  issue.kind = UopLeft;
                  issue.x = shift_x;
                  issue.x_b = shift_x + step;
                  issue.y = pos_y_q;
                end
              endcase
            end
            ArrTranspose: begin
              v_alloc = tr_count != '0;
              v_alloc_strip = tr_first;
            end
            default: ;
          endcase
        end
      end

      StReload: begin
        issue_valid = row_q != '0 || find_ready;
        issue.kind = UopDown;
        issue.x = pos_x_q;
        issue.y = reload_y_q;
        issue.load = 1'b1;
        issue.load_buffer = (row_q == '0) ? find_buffer : buffer_q;
        issue.load_row = decimate_q ? row_q : {unit_q == UnitQ2 || unit_q == UnitQ3, row_q[4:0]};
      end

      StEval: begin
        issue_valid = 1'b1;
        issue.kind  = UopHold;
        issue.eval  = 1'b1;
      end

      StTranspose: begin
        issue_valid = 1'b1;
        issue.kind = tr_odd_q ? UopTrLeft : UopTrUp;
        issue.decimate = 1'b0;
        issue.y = coord_t'({ctu_y_q, 6'd0}) - coord_t'(Cfg.RangeY) +
            coord_t'({tr_block_q[3:1], tr_cycle_q});
        issue.tr_in = !tr_flush_q;
        issue.tr_strip = tr_strip_q;
        issue.tr_half = tr_block_q[0];
        issue.out = tr_out_q;
        issue.out_slot = tr_out_slot_q;
        issue.out_col = tr_cycle_q;
        issue.out_block = tr_out_block_q;
        if (tr_cycle_q == 5'd31 && !tr_flush_q && tr_block_q == 4'(BlocksPerStrip - 1) &&
            tr_count_q != 3'd1) begin
          v_alloc = 1'b1;
          v_alloc_strip = tr_strip_q + 1'b1;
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
                buffer_q <= find_buffer;
                eval_q <= cmd_i.eval;
                tag_q <= cmd_i.tag;
                row_q <= find_ready ? 6'd1 : 6'd0;
                if (!find_ready) reload_y_q <= cmd_origin_y;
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
                  tr_slot_q <= v_alloc_slot;
                  tr_out_q <= 1'b0;
                end
              end
              default: ;
            endcase
          end
        end

        StReload: begin
          if (issue_valid) begin
            row_q <= row_q + 1'b1;
            if (row_q == '0) buffer_q <= find_buffer;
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
                tr_slot_q  <= v_alloc_slot;
              end
            end else begin
              tr_block_q <= tr_block_q + 1'b1;
            end
          end
        end

        StDrain: begin
          if (!pipe_busy) state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Pipeline: issue, clamp, address (the RAM reads), then three cycles to the
  // array. The array changes in the cycle a micro-op leaves the last stage.
  localparam int unsigned ToArray = 3;

  logic issue_valid_q;
  uop_t issue_q;
  logic clamp_valid_q;
  uop_t clamp_q;
  logic addr_valid_q;
  uop_t addr_q;
  logic [ToArray-1:0] late_valid_q;
  uop_t [ToArray-1:0] late_q;

  // Clamp stage results
  coord_t row_a_q;
  coord_t row_b_q;
  logic signed [7:0] strip_q;
  logic need_b_q;
  coord_t left_gap_q;
  coord_t right_gap_q;
  logic [11:0] col_a_q;
  logic [11:0] col_b_q;
  coord_t v_row_q;

  // Address stage results
  logic h_read_q;
  logic v_read_q;
  logic [7:0] h_row_a_q;
  logic [7:0] h_row_b_q;
  logic [5:0] h_strip_a_q;
  logic [5:0] h_strip_b_q;
  logic [6:0] h_rotate_q;
  logic [5:0] h_left_q;
  logic [5:0] h_right_q;
  logic [6:0] h_edge_q;
  logic [11:0] v_col_a_q;
  logic [11:0] v_col_b_q;
  logic [2:0] v_block_q;
  logic [4:0] v_rotate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      clamp_valid_q <= 1'b0;
      addr_valid_q  <= 1'b0;
      late_valid_q  <= '0;
    end else if (job_start_i || abort_i) begin
      issue_valid_q <= 1'b0;
      clamp_valid_q <= 1'b0;
      addr_valid_q  <= 1'b0;
      late_valid_q  <= '0;
    end else begin
      issue_valid_q <= issue_valid;
      clamp_valid_q <= issue_valid_q;
      addr_valid_q  <= clamp_valid_q;
      late_valid_q  <= {late_valid_q[ToArray-2:0], addr_valid_q};
    end
  end

  assign pipe_busy = issue_valid_q || clamp_valid_q || addr_valid_q || (|late_valid_q);

  // Clamp stage
  coord_t base_row;
  assign base_row = coord_t'({issue_q.ctu_y, 6'd0}) - coord_t'(Cfg.RangeY);

  always_ff @(posedge clk_i) begin
    issue_q <= issue;

    clamp_q <= issue_q;
    row_a_q <= clamp(issue_q.y, last_row);
    row_b_q <= clamp(issue_q.y_b, last_row);
    strip_q <= 8'(issue_q.x >>> 6);
    need_b_q <= issue_q.decimate ? issue_q.x[5:0] >= 6'd2 : issue_q.x[5:0] >= 6'd33;
    left_gap_q <= -issue_q.x;
    right_gap_q <= last_col - issue_q.x;
    col_a_q <= 12'(clamp(issue_q.x, last_col));
    col_b_q <= 12'(clamp(issue_q.x_b, last_col));
    v_row_q <= issue_q.y - base_row;
  end

  // Address stage
  coord_t clamp_base_row;
  logic [5:0] strip_a;
  coord_t left_count;
  coord_t right_count;

  assign clamp_base_row = coord_t'({clamp_q.ctu_y, 6'd0}) - coord_t'(Cfg.RangeY);
  assign strip_a = clamp_strip(strip_q, last_strip);

  always_comb begin
    if (clamp_q.x >= 0) left_count = '0;
    else if (clamp_q.decimate) left_count = (left_gap_q + coord_t'(1)) >>> 1;
    else left_count = left_gap_q;
    if (left_count > coord_t'(Dim)) left_count = coord_t'(Dim);

    if (right_gap_q < 0) right_count = '0;
    else if (clamp_q.decimate) right_count = (right_gap_q >>> 1) + coord_t'(1);
    else right_count = right_gap_q + coord_t'(1);
    if (right_count > coord_t'(Dim)) right_count = coord_t'(Dim);
  end

  always_ff @(posedge clk_i) begin
    addr_q <= clamp_q;
    h_row_a_q <= 8'(row_a_q - clamp_base_row);
    h_row_b_q <= 8'(row_b_q - clamp_base_row);
    v_col_a_q <= col_a_q;
    v_col_b_q <= col_b_q;
    v_block_q <= 3'(v_row_q >>> 5);
    v_rotate_q <= v_row_q[4:0];

    if (clamp_q.kind == UopTrUp || clamp_q.kind == UopTrLeft) begin
      h_strip_a_q <= clamp_q.tr_strip;
      h_strip_b_q <= clamp_q.tr_strip;
      h_rotate_q  <= {1'b0, clamp_q.tr_half, 5'd0};
      h_left_q    <= '0;
      h_right_q   <= 6'(Dim);
      h_edge_q    <= '0;
    end else begin
      h_strip_a_q <= strip_a;
      h_strip_b_q <= need_b_q ? clamp_strip(strip_q + 8'sd1, last_strip) : strip_a;
      h_rotate_q  <= (strip_q < 0) ? clamp_q.x[6:0] : {1'b0, clamp_q.x[5:0]};
      h_left_q    <= 6'(left_count);
      h_right_q   <= 6'(right_count);
      h_edge_q    <= {7'(strip_a) != last_strip, last_col[5:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_read_q <= 1'b0;
      v_read_q <= 1'b0;
    end else begin
      h_read_q <= clamp_valid_q && !job_start_i && !abort_i &&
          (clamp_q.kind == UopDown || ((clamp_q.kind == UopTrUp || clamp_q.kind == UopTrLeft) &&
                                       clamp_q.tr_in));
      v_read_q <= clamp_valid_q && !job_start_i && !abort_i &&
          (clamp_q.kind == UopRight || clamp_q.kind == UopLeft);
    end
  end

  always_ff @(posedge clk_i) begin
    late_q <= {late_q[ToArray-2:0], addr_q};
  end

  // Rings and source
  line_t h_line_a;
  line_t h_line_b;
  line_t v_line_a;
  line_t v_line_b;
  logic v_write;
  logic [VSlotBits-1:0] v_write_slot;
  logic [4:0] v_write_pair;
  logic [2:0] v_write_block;
  line_t [1:0] v_write_data;
  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] array;
  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] block;

  tme_hv_hring #(
      .Cfg(Cfg)
  ) u_hring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .wr_valid_i   (h_valid),
      .wr_slot_i    (h_slot),
      .wr_row_i     (h_row),
      .wr_strip_i   (h_strip),
      .wr_ctu_y_i   (h_ctu_y),
      .wr_data_i    (h_data),
      .rd_valid_i   (h_read_q),
      .rd_two_i     (addr_q.two),
      .rd_ctu_y_i   (addr_q.ctu_y),
      .rd_strip_a_i (h_strip_a_q),
      .rd_strip_b_i (h_strip_b_q),
      .rd_row_a_i   (h_row_a_q),
      .rd_row_b_i   (h_row_b_q),
      .rd_rotate_i  (h_rotate_q),
      .rd_decimate_i(addr_q.decimate),
      .rd_left_i    (h_left_q),
      .rd_right_i   (h_right_q),
      .rd_edge_i    (h_edge_q),
      .line_a_o     (h_line_a),
      .line_b_o     (h_line_b)
  );

  tme_hv_vring #(
      .Cfg(Cfg)
  ) u_vring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .alloc_i      (v_alloc),
      .alloc_strip_i(v_alloc_strip),
      .alloc_ctu_y_i(cmd_ready_o ? cmd_i.ctu_y : ctu_y_q),
      .alloc_slot_o (v_alloc_slot),
      .wr_valid_i   (v_write),
      .wr_slot_i    (v_write_slot),
      .wr_pair_i    (v_write_pair),
      .wr_block_i   (v_write_block),
      .wr_data_i    (v_write_data),
      .rd_valid_i   (v_read_q),
      .rd_two_i     (addr_q.two),
      .rd_ctu_y_i   (addr_q.ctu_y),
      .rd_col_a_i   (v_col_a_q),
      .rd_col_b_i   (v_col_b_q),
      .rd_block_i   (v_block_q),
      .rd_rotate_i  (v_rotate_q),
      .rd_decimate_i(addr_q.decimate),
      .line_a_o     (v_line_a),
      .line_b_o     (v_line_b)
  );

  tme_hv_src u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .wr_valid_i      (src_valid),
      .wr_buffer_i     (src_buffer),
      .wr_row_i        (src_row),
      .wr_last_i       (src_last),
      .wr_ctu_x_i      (src_ctu_x),
      .wr_ctu_y_i      (src_ctu_y),
      .wr_data_i       (src_data),
      .find_ctu_x_i    (find_ctu_x),
      .find_ctu_y_i    (find_ctu_y),
      .find_ready_o    (find_ready),
      .find_buffer_o   (find_buffer),
      .release_i       (accept && cmd_i.op == ArrRelease),
      .release_ctu_x_i (cmd_i.ctu_x),
      .release_ctu_y_i (cmd_i.ctu_y),
      .load_valid_i    (addr_valid_q && addr_q.load && !job_start_i && !abort_i),
      .load_buffer_i   (addr_q.load_buffer),
      .load_decimated_i(addr_q.decimate),
      .load_half_i     (addr_q.load_half),
      .load_row_i      (addr_q.load_row),
      .block_o         (block)
  );

  // Array stage
  uop_t  arr;
  logic  arr_valid;
  line_t leaving;
  line_t pair_even_q;

  assign arr = late_q[ToArray-1];
  assign arr_valid = late_valid_q[ToArray-1];

  always_comb begin
    for (int index = 0; index < Dim; index++) begin
      leaving[index] = (arr.kind == UopTrUp) ? array[0][index] : array[index][0];
    end
  end

  tme_hv_array u_array (
      .clk_i        (clk_i),
      .shift_up_i   (arr_valid && (arr.kind == UopDown || arr.kind == UopTrUp)),
      .shift_left_i (arr_valid && (arr.kind == UopRight || arr.kind == UopTrLeft)),
      .shift_right_i(arr_valid && arr.kind == UopLeft),
      .two_i        (arr.two),
      .line_a_i     ((arr.kind == UopRight || arr.kind == UopLeft) ? v_line_a : h_line_a),
      .line_b_i     ((arr.kind == UopRight || arr.kind == UopLeft) ? v_line_b : h_line_b),
      .array_o      (array)
  );

  // Transposed columns leave in pairs, the even one held for a cycle
  always_ff @(posedge clk_i) begin
    if (arr_valid && arr.out && !arr.out_col[0]) pair_even_q <= leaving;
  end

  assign v_write       = arr_valid && arr.out && arr.out_col[0];
  assign v_write_slot  = arr.out_slot;
  assign v_write_pair  = {arr.out_block[0], arr.out_col[4:1]};
  assign v_write_block = arr.out_block[3:1];
  assign v_write_data  = {leaving, pair_even_q};

  // Output to the absolute-difference array, one quadrant per pass in the
  // small build
  logic out_valid_q;
  logic [1:0] out_pass_q;
  cand_tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
      out_tag_q   <= '0;
    end else if (job_start_i || abort_i) begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
    end else if (arr_valid && arr.eval) begin
      out_valid_q <= 1'b1;
      out_pass_q  <= '0;
      out_tag_q   <= arr.tag;
    end else if (out_valid_q && out_pass_q != 2'(Passes - 1)) begin
      out_pass_q <= out_pass_q + 1'b1;
    end else begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
    end
  end

  if (Passes == 1) begin : g_whole
    assign sad_ref_o = array;
    assign sad_src_o = block;
  end else begin : g_quadrants
    localparam int unsigned Half = Dim / 2;

    always_comb begin
      for (int row = 0; row < Half; row++) begin
        for (int col = 0; col < Half; col++) begin
          sad_ref_o[row][col] = out_pass_q[1] ?
              (out_pass_q[0] ? array[row+Half][col+Half] : array[row+Half][col]) :
              (out_pass_q[0] ? array[row][col+Half] : array[row][col]);
          sad_src_o[row][col] = out_pass_q[1] ?
              (out_pass_q[0] ? block[row+Half][col+Half] : block[row+Half][col]) :
              (out_pass_q[0] ? block[row][col+Half] : block[row][col]);
        end
      end
    end
  end

  assign sad_valid_o = out_valid_q;
  assign sad_pass_o  = out_pass_q;
  assign sad_tag_o   = out_tag_q;

  // The job and the last stage carry more than this unit reads
  logic unused_fields;
  assign unused_fields = ^{job_i, arr};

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

  a_pass_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arr_valid && arr.eval |-> !(out_valid_q && out_pass_q != 2'(Passes - 1)))
  else $error("tme_hv lane %0d: evaluation overlaps the passes of the one before", Lane);

  a_array_quiet_in_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_q && out_pass_q != 2'(Passes - 1) |-> !arr_valid ||
                   arr.kind == UopHold)
  else $error("tme_hv lane %0d: array moved during the passes of a candidate", Lane);

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o && !job_start_i && !abort_i
                   |=> job_start_i || abort_i || cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("tme_hv lane %0d: command changed before it was taken", Lane);

endmodule
