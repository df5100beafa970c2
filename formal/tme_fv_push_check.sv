// Properties of a PUSH write to tme_regs, for the prover and the simulator
//
// A PUSH access that completes while the queue holds fewer than QueueDepth jobs appends the
// staging set and answers OKAY. One that completes with the queue full is answered with PSLVERR,
// pushes nothing and sets INT_STATUS.overflow. Nothing else pushes or sets overflow. The count is
// the queue's own at the start of the cycle, so a job leaving in that cycle makes no room.
module tme_fv_push_check
  import tme_pkg::*;
#(
    localparam int unsigned CountBits = $clog2(QueueDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [         11:0] paddr_i,
    input logic                 pready_i,
    input logic                 pslverr_i,
    input logic [CountBits-1:0] count_i,
    input logic                 push_i,
    input logic                 overflow_i
);

  localparam logic [11:0] PushAddr = 12'h024;
  localparam logic [CountBits-1:0] FullCount = CountBits'(QueueDepth);

  logic push_done;
  logic refused_q;
  logic overflow_q;

  assign push_done = psel_i && penable_i && pready_i && pwrite_i && paddr_i == PushAddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q  <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      refused_q  <= push_done && count_i == FullCount;
      overflow_q <= overflow_i;
    end
  end

  // Checked conditions
  logic accepted_ok;
  logic refused_ok;
  logic push_ok;
  logic overflow_ok;

  assign accepted_ok = !(push_done && count_i != FullCount) || push_i && !pslverr_i;
  assign refused_ok = !(push_done && count_i == FullCount) || !push_i && pslverr_i;
  assign push_ok = !push_i || push_done;
  assign overflow_ok = !overflow_i || overflow_q || refused_q;

`ifdef FORMAL
  logic started_q = 1'b0;
  logic held_q;
  logic [13:0] held_req_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // An APB requester: setup, then access held until PREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_req_q <= '0;
    end else begin
      held_q <= psel_i && !(penable_i && pready_i);
      held_req_q <= {pwrite_i, paddr_i, penable_i};
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      if (held_q) assume (psel_i && penable_i && {pwrite_i, paddr_i} == held_req_q[13:1]);
      if (!held_q && psel_i) assume (!penable_i);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (accepted_ok);
      assert (refused_ok);
      assert (push_ok);
      assert (!refused_q || overflow_i);
      assert (overflow_ok);
    end
  end
`else
  a_push_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted_ok);

  a_push_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_ok);

  a_push_only_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ok);

  a_overflow_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_q |-> overflow_i);

  a_overflow_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_ok);

  // Refused pushes seen, reported for the log
  int unsigned refused = 0;
  int unsigned accepted = 0;

  always @(posedge clk_i) begin
    if (rst_ni && push_done) begin
      if (count_i == FullCount) refused++;
      else accepted++;
    end
  end

  final begin
    $display("tme_fv_push_check: %0d pushes accepted, %0d refused", accepted, refused);
    if (accepted == 0) $error("tme_fv_push_check: no push was checked");
  end
`endif

endmodule
