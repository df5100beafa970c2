// Array commands for one candidate: a reload, or the shifts from the previous candidate
module tme_seq_move
  import tme_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      cand_valid_i,
    output logic      cand_ready_o,
    input  seq_cand_t cand_i,
    output logic      cmd_valid_o,
    input  logic      cmd_ready_i,
    output arr_cmd_t  cmd_o,
    output logic      idle_o
);

  localparam int unsigned DistanceBits = ImvBits;

  typedef logic signed [ImvBits-1:0] coord_t;
  typedef logic [DistanceBits-1:0] distance_t;

  logic      move_valid_q;
  logic      move_first_q;
  cand_tag_t move_tag_q;
  distance_t rest_x_q;
  distance_t rest_y_q;
  logic      move_left_q;
  logic      move_single_q;
  logic      last_q;

  coord_t    load_dx;
  coord_t    load_dy;
  logic      horizontal;
  distance_t distance;
  logic      shift_two;
  logic      shift_last;
  logic      load_single;
  distance_t load_rest_x;
  distance_t load_rest_y;
  distance_t step_rest_x;
  distance_t step_rest_y;
  logic      last;
  logic      fire;

  function automatic logic move_last(logic first, logic single, distance_t rest_x,
                                     distance_t rest_y);
    distance_t rest;
    rest = (rest_x != '0) ? rest_x : rest_y;
    if (first) return 1'b1;
    if (rest_x != '0 && rest_y != '0) return 1'b0;
    return single ? rest == distance_t'(1) : rest <= distance_t'(2);
  endfunction

  // The remaining distance is kept in array samples as magnitudes, so the last-command test is a
  // short compare. D moves one decimated sample (two MV units) per command, which is what the
  // cycle accounting charges for it.
  assign load_dx = cand_i.tag.mv.x - move_tag_q.mv.x;
  assign load_dy = cand_i.tag.mv.y - move_tag_q.mv.y;
  assign load_single = cand_i.tag.unit == UnitD;

  always_comb begin
    coord_t magnitude;
    magnitude   = load_dx[ImvBits-1] ? -load_dx : load_dx;
    load_rest_x = load_single ? distance_t'(magnitude >>> 1) : distance_t'(magnitude);
    load_rest_y = load_single ? distance_t'(load_dy >>> 1) : distance_t'(load_dy);
  end

  // Next shift, horizontal first
  assign horizontal = rest_x_q != '0;
  assign distance = horizontal ? rest_x_q : rest_y_q;
  assign shift_two = !move_single_q && distance > distance_t'(1);
  assign shift_last = move_single_q ? distance == distance_t'(1) : distance <= distance_t'(2);
  assign step_rest_x = horizontal ? rest_x_q - (shift_two ? distance_t'(2) : distance_t'(1)) :
      rest_x_q;
  assign step_rest_y = horizontal ? rest_y_q :
      rest_y_q - (shift_two ? distance_t'(2) : distance_t'(1));

  // The last-command test of the next state is formed a cycle ahead, so that the ready path starts
  // at a register.
  assign last = last_q;

  always_comb begin
    cmd_o = '0;
    cmd_o.tag = move_tag_q;
    cmd_o.eval = last;
    if (move_first_q) begin
      cmd_o.op = ArrReload;
    end else begin
      cmd_o.op  = ArrShift;
      cmd_o.two = shift_two;
      if (!horizontal) begin
        cmd_o.dir = DirDown;
      end else if (move_left_q) begin
        cmd_o.dir = DirLeft;
      end else begin
        cmd_o.dir = DirRight;
      end
    end
  end

  assign cmd_valid_o = move_valid_q;
  assign fire = cmd_valid_o && cmd_ready_i;
  assign cand_ready_o = !move_valid_q || (cmd_ready_i && last);
  assign idle_o = !move_valid_q;

  logic unused_cost;
  assign unused_cost = ^cand_i.cost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
    end else if (flush_i) begin
      move_valid_q <= 1'b0;
    end else if (cand_ready_o) begin
      move_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i && cand_ready_o) begin
      move_first_q <= cand_i.first;
      move_tag_q <= cand_i.tag;
      move_left_q <= load_dx[ImvBits-1];
      move_single_q <= load_single;
      rest_x_q <= load_rest_x;
      rest_y_q <= load_rest_y;
      last_q <= move_last(cand_i.first, load_single, load_rest_x, load_rest_y);
    end else if (fire && !move_first_q) begin
      rest_x_q <= step_rest_x;
      rest_y_q <= step_rest_y;
      last_q   <= move_last(1'b0, move_single_q, step_rest_x, step_rest_y);
    end
  end

  // Checks
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i && !flush_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("tme_seq_move: command changed while stalled");

  a_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    move_valid_q |-> last_q == (move_first_q || (shift_last && (!horizontal || rest_y_q == '0))))
  else $error("tme_seq_move: last-command flag does not match the remaining distance");

  a_moves_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i && cand_ready_o && !cand_i.first |-> !load_dy[ImvBits-1] &&
        (load_dx != '0 || load_dy != '0))
  else $error("tme_seq_move: move up or empty move");

endmodule
