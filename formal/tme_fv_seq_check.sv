// Progress of a search lane, for the prover and the simulator
//
// Once the sequencer has taken a CTU with its predictors, it must offer the CTU's done within
// budget + 5 * DrainCycles + Latency + Overhead counted cycles. The cycle accounting charges a
// drain candidate a reload and an evaluation, 32 + SadPasses cycles, which is the default of
// DrainCycles. A cycle in which the array or the end handshake holds the sequencer is not counted.
// Every evaluated candidate must come back from the trackers, in order, within Latency cycles of
// its command, which the proof assumes and the simulator checks. With Exact the proof takes it to
// come back exactly Latency cycles after its command.
module tme_fv_seq_check
  import tme_pkg::*;
#(
    parameter int unsigned SadPasses = 4,
    parameter int unsigned DrainCycles = 32 + SadPasses,
    parameter int unsigned Latency = 8,
    parameter int unsigned Overhead = 16,
    parameter bit Exact = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start_i,
    input logic                  abort_i,
    input logic [BudgetBits-1:0] budget_i,
    input logic                  start_valid_i,
    input logic                  start_ready_i,
    input logic                  cmd_valid_i,
    input logic                  cmd_ready_i,
    input arr_cmd_t              cmd_i,
    input logic                  track_valid_i,
    input unit_e                 track_unit_i,
    input logic                  end_valid_i,
    input logic                  end_ready_i,
    input logic                  done_valid_i
);

  localparam int unsigned Drain = NumUnits * DrainCycles;
  localparam int unsigned Fixed = Drain + Latency + Overhead;
  localparam int unsigned CountBits = BudgetBits + 1;

  typedef logic [CountBits-1:0] count_t;

  logic flush;
  logic take;
  logic held;
  logic following_q;
  count_t count_q;
  count_t bound_q;
  logic progress_ok;

  assign flush = job_start_i || abort_i;
  assign take = start_valid_i && start_ready_i && !flush;
  assign held = cmd_valid_i && !cmd_ready_i || end_valid_i && !end_ready_i;

  // Followed CTU and its counted cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      count_q <= '0;
      bound_q <= '0;
    end else if (flush || following_q && done_valid_i) begin
      following_q <= 1'b0;
      count_q <= '0;
    end else if (take) begin
      following_q <= 1'b1;
      count_q <= '0;
      bound_q <= count_t'(budget_i) + count_t'(Fixed);
    end else if (following_q && !held && count_q <= bound_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign progress_ok = !following_q || count_q <= bound_q;

  // Evaluated candidates in the array, SAD pipeline and trackers, by age
  logic [Latency-1:0] flight_q;
  unit_e [Latency-1:0] flight_unit_q;
  logic [Latency-1:0] flight_left;
  logic eval;
  logic track_ok;
  int oldest;

  assign eval = cmd_valid_i && cmd_ready_i && cmd_i.eval && !flush;

  always_comb begin
    oldest = -1;
    for (int age = 0; age < Latency; age++) begin
      if (flight_q[age]) oldest = age;
    end
    flight_left = flight_q;
    if (track_valid_i && oldest >= 0) flight_left[oldest] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (flush) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_left[Latency-2:0], eval};
    end
  end

  always_ff @(posedge clk_i) begin
    flight_unit_q <= {flight_unit_q[Latency-2:0], cmd_i.tag.unit};
  end

  // A track answers the oldest candidate in flight, and none may stay past Latency cycles
  assign track_ok = flush || (!track_valid_i || oldest >= 0 && track_unit_i == flight_unit_q[oldest])
      && !flight_left[Latency-1] && (!Exact || track_valid_i == flight_q[Latency-1]);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (track_ok);
  end

  always @(posedge clk_i) begin
    if (rst_ni) assert (progress_ok);
  end
`else
  a_lane_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);

  // What the proof assumes of the trackers
  a_track_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_ok);

  // CTUs followed to their done, so that a run without any fails
  int unsigned searched = 0;
  int most = 0;

  always @(posedge clk_i) begin
    if (rst_ni && following_q && done_valid_i && !flush) begin
      searched++;
      if (int'(count_q) - int'(bound_q - Fixed) > most) most = int'(count_q) - int'(bound_q - Fixed);
    end
  end

  final begin
    $display("tme_fv_seq_check: %0d CTUs searched, at most %0d cycles past the budget of %0d",
             searched, most, Fixed);
    if (searched == 0) $error("tme_fv_seq_check: no CTU was followed to its done");
  end
`endif

endmodule
