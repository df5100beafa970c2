// Job queue of the register block
//
// The queue is a tme_fifo whose head is read straight from its flops, and full and count come
// from the FIFO's count register, so the APB decode that looks at them sees no path through the
// validation logic. A push into a full queue is dropped, and the register block refuses it before
// it gets here.
module tme_regs_queue
  import tme_pkg::*;
#(
    parameter  type         entry_t   = tme_pkg::job_t,
    parameter  int unsigned Depth     = QueueDepth,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  entry_t                 entry_i,
    input  logic                   pop_i,
    output logic                   valid_o,
    output entry_t                 head_o,
    output logic   [CountBits-1:0] count_o,
    output logic                   full_o
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  logic in_ready;

  tme_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (entry_i),
      .out_valid_o(valid_o),
      .out_ready_i(pop_i),
      .out_data_o (head_o),
      .count_o    (count_o)
  );

  assign full_o = count_o == FullCount;

  // Assertions
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("tme_regs_queue: unknown push or pop");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("tme_regs_queue: push into a full queue");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o)
  else $error("tme_regs_queue: pop from an empty queue");

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= FullCount)
  else $error("tme_regs_queue: count past the depth");

  a_full_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == !in_ready)
  else $error("tme_regs_queue: full flag disagrees with the FIFO");

  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !pop_i |=> $stable(head_o))
  else $error("tme_regs_queue: head changed without a pop");

endmodule
