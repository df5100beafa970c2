// Hexagon rows and snake walk of the sequencer
//
// A pass is turned into the rows of its hexagon that lie inside the job's range, one row per
// cycle, and the rows are walked in snake order, one candidate per cycle. Each candidate leaves
// with its counted cost, so the budget check downstream is a single compare.
module tme_seq_walk
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    input  logic      [7:0] range_x_i,
    input  logic      [7:0] range_y_i,
    input  logic            pass_valid_i,
    output logic            pass_ready_o,
    input  seq_pass_t       pass_i,
    output logic            cand_valid_o,
    input  logic            cand_ready_i,
    output seq_cand_t       cand_o,
    output logic            busy_o
);

  localparam int unsigned CoordBits = ImvBits;
  localparam int unsigned RoomBits = 10;
  localparam int unsigned ReloadCycles = 32;
  localparam int unsigned StepGapCycles = 4;
  localparam int unsigned EvalCycles = Cfg.SadPasses;

  typedef logic signed [CoordBits-1:0] coord_t;
  typedef logic signed [RoomBits-1:0] room_t;

  typedef struct packed {
    unit_e      unit;
    logic [2:0] step;
    logic       drain;
    logic       fine;
  } pass_id_t;

  // Row with its cut, before the clip to the range
  typedef struct packed {
    pass_id_t id;
    coord_t   x;
    coord_t   y;
    room_t    half_w;
    room_t    cut;
    room_t    left_room;
    room_t    right_room;
    logic     forward;
    logic     first;
  } cut_row_t;

  // Clipped row
  typedef struct packed {
    pass_id_t id;
    coord_t   y;
    coord_t   left;
    coord_t   right;
    logic     forward;
    logic     first;
  } row_t;

  function automatic room_t lattice_floor(room_t value, logic fine);
    return fine ? value : {value[RoomBits-1:1], 1'b0};
  endfunction

  function automatic room_t room_min(room_t a, room_t b);
    return (a < b) ? a : b;
  endfunction

  // Pass setup
  logic     pass_valid_q;
  pass_id_t pass_id_q;
  coord_t   pass_x_q;
  coord_t   pass_y_q;
  room_t    pass_half_w_q;
  room_t    pass_cut_base_q;
  room_t    pass_left_room_q;
  room_t    pass_right_room_q;
  room_t    row_dy_q;
  room_t    row_last_dy_q;
  logic     row_last_q;
  logic     row_odd_q;
  logic     row_first_q;

  room_t    setup_half_h;
  room_t    setup_top;
  room_t    setup_bottom;
  room_t    setup_left_room;
  room_t    setup_right_room;
  logic     pass_take;
  logic     row_emit;
  room_t    row_next_dy;

  logic     cut_valid_q;
  cut_row_t cut_row_q;
  logic     cut_ready;
  room_t    row_abs_dy;
  room_t    row_cut;

  logic     clip_valid_q;
  row_t     clip_row_q;
  logic     clip_ready;
  room_t    clip_half_w;
  room_t    clip_width;
  room_t    clip_left;
  room_t    clip_right;

  always_comb begin
    room_t x;
    room_t y;
    room_t range_x;
    room_t range_y;
    x = RoomBits'(pass_i.start.x);
    y = RoomBits'(pass_i.start.y);
    range_x = RoomBits'(range_x_i);
    range_y = RoomBits'(range_y_i);
    setup_half_h = lattice_floor(RoomBits'(pass_i.half_h), pass_i.fine);
    setup_top = room_min(setup_half_h, lattice_floor(y + range_y, pass_i.fine));
    setup_bottom = room_min(setup_half_h, lattice_floor(range_y - 1'b1 - y, pass_i.fine));
    setup_left_room = lattice_floor(x + range_x, pass_i.fine);
    setup_right_room = lattice_floor(range_x - 1'b1 - x, pass_i.fine);
  end

  // The last-row test is kept in a register to keep its compare off the ready path.
  assign row_next_dy = row_dy_q + (pass_id_q.fine ? room_t'(1) : room_t'(2));
  assign row_emit = pass_valid_q && cut_ready;
  assign pass_ready_o = !pass_valid_q || (row_emit && row_last_q);
  assign pass_take = pass_valid_i && pass_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
    end else if (flush_i) begin
      pass_valid_q <= 1'b0;
    end else if (pass_take) begin
      pass_valid_q <= 1'b1;
    end else if (row_emit && row_last_q) begin
      pass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_take) begin
      pass_id_q <= '{
          unit: pass_i.unit,
          step: pass_i.step,
          drain: pass_i.drain,
          fine: pass_i.fine
      };
      pass_x_q <= pass_i.start.x;
      pass_y_q <= pass_i.start.y;
      pass_half_w_q <= RoomBits'(pass_i.half_w);
      pass_cut_base_q <= RoomBits'(pass_i.corner) - RoomBits'(pass_i.half_h);
      pass_left_room_q <= setup_left_room;
      pass_right_room_q <= setup_right_room;
      row_dy_q <= -setup_top;
      row_last_dy_q <= setup_bottom;
      row_last_q <= -setup_top == setup_bottom;
      row_odd_q <= 1'b0;
      row_first_q <= 1'b1;
    end else if (row_emit) begin
      row_dy_q <= row_next_dy;
      row_last_q <= row_next_dy == row_last_dy_q;
      row_odd_q <= !row_odd_q;
      row_first_q <= 1'b0;
    end
  end

  // Row cut by the corner
  assign row_abs_dy = row_dy_q[RoomBits-1] ? -row_dy_q : row_dy_q;

  always_comb begin
    room_t excess;
    excess  = row_abs_dy + pass_cut_base_q;
    row_cut = excess[RoomBits-1] ? '0 : excess;
  end

  assign cut_ready = !cut_valid_q || clip_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else if (flush_i) begin
      cut_valid_q <= 1'b0;
    end else if (cut_ready) begin
      cut_valid_q <= row_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_emit && cut_ready) begin
      cut_row_q <= '{
          id: pass_id_q,
          x: pass_x_q,
          y: pass_y_q + coord_t'(row_dy_q),
          half_w: pass_half_w_q,
          cut: row_cut,
          left_room: pass_left_room_q,
          right_room: pass_right_room_q,
          forward: !row_odd_q,
          first: row_first_q
      };
    end
  end

  // Row clipped to the range
  assign clip_half_w = cut_row_q.half_w - cut_row_q.cut;
  assign clip_width  = lattice_floor(clip_half_w[RoomBits-1] ? '0 : clip_half_w, cut_row_q.id.fine);
  assign clip_left   = room_min(clip_width, cut_row_q.left_room);
  assign clip_right  = room_min(clip_width, cut_row_q.right_room);

  logic walk_row_take;

  assign clip_ready = !clip_valid_q || walk_row_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_valid_q <= 1'b0;
    end else if (flush_i) begin
      clip_valid_q <= 1'b0;
    end else if (clip_ready) begin
      clip_valid_q <= cut_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_valid_q && clip_ready) begin
      clip_row_q <= '{
          id: cut_row_q.id,
          y: cut_row_q.y,
          left: cut_row_q.x - coord_t'(clip_left),
          right: cut_row_q.x + coord_t'(clip_right),
          forward: cut_row_q.forward,
          first: cut_row_q.first
      };
    end
  end

  // Snake walk
  logic     walk_loaded_q;
  row_t     walk_row_q;
  coord_t   walk_x_q;
  logic     walk_at_end_q;
  logic     emit_at_end;
  logic     walk_next_in_row;
  logic     point_load;
  logic     point_emit;
  coord_t   emit_x;
  coord_t   emit_y;
  pass_id_t emit_id;
  logic     emit_first;
  coord_t   lattice_step;

  assign lattice_step = walk_row_q.id.fine ? coord_t'(1) : coord_t'(2);
  assign walk_next_in_row = walk_loaded_q && !walk_at_end_q;
  assign walk_row_take = point_load && !walk_next_in_row && clip_valid_q;
  assign point_emit = point_load && (walk_next_in_row || clip_valid_q);

  always_comb begin
    if (walk_next_in_row) begin
      emit_x = walk_row_q.forward ? walk_x_q + lattice_step : walk_x_q - lattice_step;
      emit_y = walk_row_q.y;
      emit_id = walk_row_q.id;
      emit_first = 1'b0;
      emit_at_end = emit_x == (walk_row_q.forward ? walk_row_q.right : walk_row_q.left);
    end else begin
      emit_x = clip_row_q.forward ? clip_row_q.left : clip_row_q.right;
      emit_y = clip_row_q.y;
      emit_id = clip_row_q.id;
      emit_first = clip_row_q.first;
      emit_at_end = clip_row_q.left == clip_row_q.right;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_loaded_q <= 1'b0;
    end else if (flush_i) begin
      walk_loaded_q <= 1'b0;
    end else if (walk_row_take) begin
      walk_loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_row_take) begin
      walk_row_q <= clip_row_q;
    end
    if (point_emit) begin
      walk_x_q <= emit_x;
      walk_at_end_q <= emit_at_end;
    end
  end

  // Visited point with the one before it
  logic     point_valid_q;
  pass_id_t point_id_q;
  coord_t   point_x_q;
  coord_t   point_y_q;
  coord_t   point_prev_x_q;
  logic     point_first_q;
  logic     point_new_row_q;
  logic     cand_load;

  assign cand_load  = !cand_valid_o || cand_ready_i;
  assign point_load = !point_valid_q || cand_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
    end else if (flush_i) begin
      point_valid_q <= 1'b0;
    end else if (point_load) begin
      point_valid_q <= point_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_emit) begin
      point_id_q <= emit_id;
      point_x_q <= emit_x;
      point_y_q <= emit_y;
      point_prev_x_q <= walk_x_q;
      point_first_q <= emit_first;
      point_new_row_q <= !walk_next_in_row;
    end
  end

  // Candidate with its counted cost. A new row lies one lattice step down, whose half shift is
  // covered by the evaluation, so only the sideways distance is charged.
  logic [8:0] row_skip;
  logic       point_gap;

  always_comb begin
    coord_t distance;
    distance = point_x_q - point_prev_x_q;
    if (distance[CoordBits-1]) distance = -distance;
    row_skip = 9'((distance + 1'b1) >> 1);
  end

  assign point_gap = point_first_q && (point_id_q.unit == UnitD) && !point_id_q.drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
    end else if (flush_i) begin
      cand_valid_o <= 1'b0;
    end else if (cand_load) begin
      cand_valid_o <= point_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid_q && cand_load) begin
      cand_o.tag <= '{
          unit: point_id_q.unit,
          mv: '{x: point_x_q, y: point_y_q},
          step: point_id_q.step,
          drain: point_id_q.drain
      };
      cand_o.first <= point_first_q;
      if (point_first_q) begin
        cand_o.cost <= 9'(ReloadCycles + EvalCycles) + (point_gap ? 9'(StepGapCycles) : 9'd0);
      end else if (point_new_row_q) begin
        cand_o.cost <= row_skip + 9'(EvalCycles);
      end else begin
        cand_o.cost <= 9'(EvalCycles);
      end
    end
  end

  logic unused_fields;
  assign unused_fields = walk_row_q.first ^ point_id_q.fine;

  assign busy_o = pass_valid_q || cut_valid_q || clip_valid_q || walk_next_in_row ||
      point_valid_q || cand_valid_o;

  // Checks
  a_pass_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !pass_ready_o && !flush_i |=> pass_valid_i && $stable(
      pass_i
  ))
  else $error("tme_seq_walk: pass changed while stalled");

  a_rows_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_q |-> row_last_q == (row_dy_q == row_last_dy_q) &&
        (row_last_q || row_dy_q < row_last_dy_q))
  else $error("tme_seq_walk: row counter passed the bottom row");

  a_walk_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_loaded_q |-> walk_at_end_q == (walk_x_q == (walk_row_q.forward ? walk_row_q.right :
        walk_row_q.left)))
  else $error("tme_seq_walk: row end flag does not match the walk position");

  a_row_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clip_valid_q |-> clip_row_q.left <= clip_row_q.right)
  else $error("tme_seq_walk: empty row");

  a_cand_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && !cand_ready_i && !flush_i |=> cand_valid_o && $stable(
      cand_o
  ))
  else $error("tme_seq_walk: candidate changed while stalled");

endmodule
