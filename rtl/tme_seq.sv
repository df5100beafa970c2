// Microcode sequencer of one search lane
//
// For each CTU we fetch the predictors from tme_mvp, transpose the new strips, then run the
// program step by step over D, Q0, Q1, Q2 and Q3. Every pass is clamped, walked in snake order
// and turned into array commands, while a counter charges each candidate its cycles against the
// budget. At the first candidate past the budget we stop and evaluate the step-1 start point of
// every unit that has none yet.
module tme_seq
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  job_t                        job_i,
    input  logic                        job_start_i,
    input  logic                        abort_i,
    input  program_t                    program_i,
    input  logic                        fetch_valid_i,
    output logic                        fetch_ready_o,
    input  fetch_info_t                 fetch_i,
    output logic                        start_valid_o,
    input  unit_start_t  [NumUnits-1:0] start_i,
    input  logic                        start_ready_i,
    input  imv_t         [NumUnits-1:0] prior_i,
    input  logic                        track_valid_i,
    input  unit_e                       track_unit_i,
    output logic                        cmd_valid_o,
    input  logic                        cmd_ready_i,
    output arr_cmd_t                    cmd_o,
    output logic                        end_valid_o,
    input  logic                        end_ready_i,
    output logic                        done_valid_o,
    input  logic                        done_ready_i,
    output ctu_token_t                  done_token_o,
    output search_info_t                done_o
);

  localparam int unsigned PendingBits = 8;
  localparam int unsigned ValueBits = ImvBits + 1;
  localparam logic [2:0] LastStep = 3'(StepsPerProgram - 1);

  typedef logic signed [ValueBits-1:0] value_t;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqStart,
    SeqTranspose,
    SeqRun,
    SeqRelease,
    SeqFlush,
    SeqEnd,
    SeqDone
  } seq_state_e;

  typedef enum logic [1:0] {
    PassBase,
    PassClamp,
    PassHold,
    PassFinished
  } pass_state_e;

  // Clamp into [-range, range - 1], keeping the parity of the distance to the edge
  function automatic logic signed [ImvBits-1:0] clamp_parity(value_t value, logic [7:0] range);
    value_t low;
    value_t high;
    value_t result;
    logic   unused_sign;
    low  = -value_t'({1'b0, range});
    high = value_t'({1'b0, range}) - 1'b1;
    if (value < low) begin
      result = (low[0] == value[0]) ? low : low + 1'b1;
    end else if (value > high) begin
      result = (high[0] == value[0]) ? high : high - 1'b1;
    end else begin
      result = value;
    end
    unused_sign = result[ValueBits-1];
    return result[ImvBits-1:0];
  endfunction

  seq_state_e                                    state_q;
  logic                                          aborted_q;
  logic                                          fetch_pop_q;
  ctu_token_t                                    token_q;

  pass_state_e                                   pass_state_q;
  logic        [           2:0]                  pass_step_q;
  unit_e                                         pass_unit_q;
  logic                                          pass_drain_q;
  value_t                                        base_x_q;
  value_t                                        base_y_q;
  seq_pass_t                                     pass_q;
  step_t                                         step_word;
  imv_t                                          base;
  logic                                          base_wait;
  logic                                          unit_skip;
  logic                                          unit_last;
  logic                                          program_last;

  logic                                          walk_flush;
  logic                                          pass_valid;
  logic                                          pass_ready;
  logic                                          walk_busy;
  logic                                          cand_valid;
  logic                                          cand_ready;
  seq_cand_t                                     cand;

  logic                                          budget_ok;
  logic                                          take;
  logic                                          accept;
  logic                                          stop;
  logic        [BudgetBits-1:0]                  remaining_q;
  logic        [BudgetBits-1:0]                  spent_q;
  logic                                          budget_stop_q;
  logic        [  NumUnits-1:0]                  visited_q;
  logic        [  NumUnits-1:0][PendingBits-1:0] pending_q;
  logic                                          pending_clear;
  logic        [  NumUnits-1:0]                  pending_up;
  logic        [  NumUnits-1:0]                  pending_down;

  logic                                          move_valid;
  logic                                          move_ready;
  logic                                          move_cmd_valid;
  logic                                          move_cmd_ready;
  arr_cmd_t                                      move_cmd;
  logic                                          move_idle;

  logic                                          out_free;
  logic                                          out_load;
  arr_cmd_t                                      out_cmd;

  // CTU control
  // The fetch token is popped in the cycle after the start handshake, so start_ready_i does not
  // reach fetch_ready_o through logic. token_q has already been taken from it by then.
  assign fetch_ready_o = aborted_q || fetch_pop_q;
  assign start_valid_o = state_q == SeqStart;
  assign end_valid_o   = state_q == SeqEnd;
  assign done_valid_o  = state_q == SeqDone;
  assign pending_clear = pending_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SeqIdle;
      aborted_q <= 1'b0;
    end else if (job_start_i) begin
      state_q   <= SeqIdle;
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      state_q   <= SeqIdle;
      aborted_q <= 1'b1;
    end else begin
      case (state_q)
        SeqIdle: if (fetch_valid_i && !aborted_q) state_q <= SeqStart;
        SeqStart: if (start_ready_i) state_q <= SeqTranspose;
        SeqTranspose: if (out_free) state_q <= SeqRun;
        SeqRun: if (pass_state_q == PassFinished && !walk_busy && move_idle) state_q <= SeqRelease;
        SeqRelease: if (out_free) state_q <= SeqFlush;
        SeqFlush: if (pending_clear && !cmd_valid_o) state_q <= SeqEnd;
        SeqEnd: if (end_ready_i) state_q <= SeqDone;
        SeqDone: if (done_ready_i) state_q <= SeqIdle;
        default: state_q <= SeqIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pop_q <= 1'b0;
    end else begin
      fetch_pop_q <= state_q == SeqStart && start_ready_i && !abort_i && !job_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SeqStart && start_ready_i) token_q <= fetch_i.token;
  end

  // Pass control
  assign step_word = pass_drain_q ? program_i[0] : program_i[pass_step_q];
  assign unit_skip = pass_drain_q && visited_q[pass_unit_q];
  assign unit_last = pass_unit_q == UnitQ3;
  assign program_last = pass_drain_q || step_word.last || pass_step_q == LastStep;
  assign base_wait = !pass_drain_q && step_word.src == SrcPrior &&
      (walk_busy || pending_q[pass_unit_q] != '0);
  assign pass_valid = pass_state_q == PassHold;

  always_comb begin
    case (start_src_e'(step_word.src))
      SrcSpatial: base = start_i[pass_unit_q].spatial;
      SrcTemporal: base = start_i[pass_unit_q].temporal;
      SrcMvp: base = start_i[pass_unit_q].mvp;
      SrcPrior: base = prior_i[pass_unit_q];
      default: base = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_state_q <= PassFinished;
      pass_step_q  <= '0;
      pass_unit_q  <= UnitD;
      pass_drain_q <= 1'b0;
    end else if (job_start_i || abort_i || (state_q == SeqStart && start_ready_i)) begin
      pass_state_q <= PassBase;
      pass_step_q  <= '0;
      pass_unit_q  <= UnitD;
      pass_drain_q <= 1'b0;
    end else if (stop) begin
      pass_state_q <= PassBase;
      pass_unit_q  <= UnitD;
      pass_drain_q <= 1'b1;
    end else if (state_q == SeqRun) begin
      case (pass_state_q)
        PassBase:
        if (unit_skip) begin
          if (unit_last) pass_state_q <= PassFinished;
          else pass_unit_q <= unit_e'(pass_unit_q + 1'b1);
        end else if (!base_wait) begin
          pass_state_q <= PassClamp;
        end
        PassClamp: pass_state_q <= PassHold;
        PassHold:
        if (pass_ready) begin
          if (!unit_last) begin
            pass_unit_q  <= unit_e'(pass_unit_q + 1'b1);
            pass_state_q <= PassBase;
          end else if (program_last) begin
            pass_state_q <= PassFinished;
          end else begin
            pass_unit_q  <= UnitD;
            pass_step_q  <= pass_step_q + 1'b1;
            pass_state_q <= PassBase;
          end
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_state_q == PassBase) begin
      base_x_q <= value_t'(base.x) + value_t'(step_word.off_x);
      base_y_q <= value_t'(base.y) + value_t'(step_word.off_y);
    end
    if (pass_state_q == PassClamp) begin
      pass_q.unit <= pass_unit_q;
      pass_q.step <= pass_drain_q ? '0 : pass_step_q;
      pass_q.drain <= pass_drain_q;
      pass_q.fine <= pass_unit_q != UnitD && step_word.rate == 2'd1;
      pass_q.start.x <= clamp_parity(base_x_q, job_i.range_x);
      pass_q.start.y <= clamp_parity(base_y_q, job_i.range_y);
      pass_q.half_w <= pass_drain_q ? '0 : step_word.half_w;
      pass_q.half_h <= pass_drain_q ? '0 : step_word.half_h;
      pass_q.corner <= pass_drain_q ? '0 : step_word.corner;
    end
  end

  // Lattice and snake
  assign walk_flush = stop || abort_i || job_start_i;

  tme_seq_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (walk_flush),
      .range_x_i   (job_i.range_x),
      .range_y_i   (job_i.range_y),
      .pass_valid_i(pass_valid),
      .pass_ready_o(pass_ready),
      .pass_i      (pass_q),
      .cand_valid_o(cand_valid),
      .cand_ready_i(cand_ready),
      .cand_o      (cand),
      .busy_o      (walk_busy)
  );

  // Budget
  assign budget_ok = {{(BudgetBits - $bits(cand.cost)) {1'b0}}, cand.cost} <= remaining_q;
  assign cand_ready = move_ready;
  assign take = cand_valid && cand_ready;
  assign accept = take && (cand.tag.drain || budget_ok);
  assign stop = take && !cand.tag.drain && !budget_ok;
  assign move_valid = cand_valid && (cand.tag.drain || budget_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      spent_q <= '0;
      budget_stop_q <= 1'b0;
      visited_q <= '0;
    end else if (state_q == SeqStart && start_ready_i) begin
      remaining_q <= job_i.budget;
      spent_q <= '0;
      budget_stop_q <= 1'b0;
      visited_q <= '0;
    end else begin
      if (accept && !cand.tag.drain) begin
        remaining_q <= remaining_q - BudgetBits'(cand.cost);
        spent_q <= spent_q + BudgetBits'(cand.cost);
        visited_q[cand.tag.unit] <= 1'b1;
      end
      if (stop) budget_stop_q <= 1'b1;
    end
  end

  // Candidates issued but not yet tracked, per unit
  always_comb begin
    for (int unit = 0; unit < NumUnits; unit++) begin
      pending_up[unit]   = accept && cand.tag.unit == unit_e'(unit);
      pending_down[unit] = track_valid_i && track_unit_i == unit_e'(unit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (job_start_i || abort_i) begin
      pending_q <= '0;
    end else begin
      for (int unit = 0; unit < NumUnits; unit++) begin
        if (pending_up[unit] && !pending_down[unit]) begin
          pending_q[unit] <= pending_q[unit] + 1'b1;
        end else if (pending_down[unit] && !pending_up[unit]) begin
          pending_q[unit] <= pending_q[unit] - 1'b1;
        end
      end
    end
  end

  // Commands
  assign move_cmd_ready = out_free && state_q == SeqRun;

  tme_seq_move u_move (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_i || job_start_i),
      .cand_valid_i(move_valid),
      .cand_ready_o(move_ready),
      .cand_i      (cand),
      .cmd_valid_o (move_cmd_valid),
      .cmd_ready_i (move_cmd_ready),
      .cmd_o       (move_cmd),
      .idle_o      (move_idle)
  );

  assign out_free = !cmd_valid_o || cmd_ready_i;

  always_comb begin
    out_load = 1'b0;
    out_cmd = '0;
    out_cmd.ctu_y = token_q.ctu_y;
    case (state_q)
      SeqTranspose: begin
        out_load = 1'b1;
        out_cmd.op = ArrTranspose;
        out_cmd.ctu_x = token_q.ctu_x;
      end
      SeqRun: begin
        out_load = move_cmd_valid;
        out_cmd = move_cmd;
        out_cmd.ctu_x = token_q.ctu_x;
        out_cmd.ctu_y = token_q.ctu_y;
      end
      SeqRelease: begin
        out_load = 1'b1;
        out_cmd.op = ArrRelease;
        out_cmd.ctu_x = token_q.ctu_x;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_o <= 1'b0;
    end else if (abort_i || job_start_i) begin
      cmd_valid_o <= 1'b0;
    end else if (out_free) begin
      cmd_valid_o <= out_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && out_load) cmd_o <= out_cmd;
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_i, fetch_i, step_word};

  // Result
  assign done_token_o  = token_q;

  always_comb begin
    done_o = '0;
    done_o.budget_stop = budget_stop_q;
    // Counted up beside the budget, so that job_i.budget does not reach done_o through logic
    done_o.cycles = spent_q;
  end

  // Checks
  a_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_o && !start_ready_i && !abort_i && !job_start_i |=> start_valid_o)
  else $error("tme_seq: start request dropped");

  a_fetch_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_o && !abort_i |-> fetch_valid_i)
  else $error("tme_seq: fetch token left while its predictors were requested");

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i && !abort_i && !job_start_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("tme_seq: command changed while stalled");

  a_end_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid_o && !end_ready_i && !abort_i && !job_start_i |=> end_valid_o)
  else $error("tme_seq: end request dropped");

  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i && !abort_i && !job_start_i |=> done_valid_o && $stable(
      {done_o, done_token_o}
  ))
  else $error("tme_seq: done changed while stalled");

  a_track_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_valid_i |-> pending_q[track_unit_i] != '0)
  else $error("tme_seq: candidate tracked that was never issued");

  a_pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> pending_q[cand.tag.unit] != '1)
  else $error("tme_seq: pending count overflow");

  a_eval_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && cmd_o.eval |->
        value_t'(cmd_o.tag.mv.x) >= -value_t'({1'b0, job_i.range_x}) &&
        value_t'(cmd_o.tag.mv.x) < value_t'({1'b0, job_i.range_x}) &&
        value_t'(cmd_o.tag.mv.y) >= -value_t'({1'b0, job_i.range_y}) &&
        value_t'(cmd_o.tag.mv.y) < value_t'({1'b0, job_i.range_y}))
  else $error("tme_seq: candidate outside the range");

  a_spent_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {SeqRun, SeqRelease, SeqFlush, SeqEnd, SeqDone} |->
        spent_q + remaining_q == job_i.budget)
  else $error("tme_seq: spent and remaining cycles do not add up to the budget");

  a_fetch_popped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_pop_q |-> fetch_valid_i)
  else $error("tme_seq: fetch token gone before it was popped");

  a_within_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {SeqRun, SeqRelease, SeqFlush, SeqEnd, SeqDone} |-> remaining_q <= job_i.budget)
  else $error("tme_seq: search cycles above the budget");

  // The 3-bit unit of a pass indexes the five units' visited flags, pending counts and starts
  a_pass_unit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_unit_q <= UnitQ3)
  else $error("tme_seq: pass unit out of range");

endmodule
