// Properties of the job queue tme_regs_queue, for the prover and the simulator
//
// One job, picked as it is pushed, is followed with the number of jobs ahead of it. Because the
// pick is free, checking that job at the head covers every job, so jobs leave in push order with
// none lost or duplicated. A push into a full queue must leave it unchanged.
module tme_fv_queue_check #(
    parameter  int unsigned Width     = 2,
    parameter  int unsigned Depth     = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_i,
    input logic [    Width-1:0] entry_i,
    input logic                 pop_i,
    input logic                 valid_i,
    input logic [    Width-1:0] head_i,
    input logic [CountBits-1:0] count_i,
    input logic                 full_i
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  logic pick;
  logic push;
  logic pop;
  logic head_checked;
  logic [CountBits-1:0] model_count_q;
  logic tracked_q;
  logic [Width-1:0] tracked_entry_q;
  logic [CountBits-1:0] ahead_q;

`ifndef FORMAL
  always @(negedge clk_i) pick <= 1'($urandom_range(3) == 0);
`endif

  assign push = push_i && model_count_q != FullCount;
  assign pop = pop_i && model_count_q != '0;
  assign head_checked = tracked_q && ahead_q == '0;

  // Reference count and the tracked job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_entry_q <= '0;
      ahead_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountBits'(push) - CountBits'(pop);
      if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracked_q && push && pick) begin
        tracked_q <= 1'b1;
        tracked_entry_q <= entry_i;
        ahead_q <= model_count_q - CountBits'(pop);
      end
    end
  end

  // Checked conditions
  logic count_ok;
  logic head_ok;

  assign count_ok = count_i == model_count_q && full_i == (model_count_q == FullCount) &&
      valid_i == (model_count_q != '0) && (!tracked_q || ahead_q < model_count_q);
  assign head_ok = !head_checked || head_i == tracked_entry_q;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (count_ok);
      assert (head_ok);
    end
  end
`else
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_ok);

  // Jobs followed to the head, so that a run without any fails
  int unsigned checks = 0;

  always @(posedge clk_i) if (rst_ni && head_checked && pop) checks++;

  final begin
    $display("tme_fv_queue_check: %0d jobs followed to the head", checks);
    if (checks == 0) $error("tme_fv_queue_check: no job was followed to the head");
  end
`endif

endmodule
