// Job queue of the register block
//
// Jobs are written at the tail on a push and leave from the head on a pop, in push order. The head
// is read straight from the flops, and full and count come from registers only, so the APB decode
// that looks at them sees no path through the validation logic. A push into a full queue is
// dropped, and the register block refuses it before it gets here.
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

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrBits-1:0] LastPtr = PtrBits'(Depth - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  entry_t [Depth-1:0] entries_q;
  logic [PtrBits-1:0] tail_q;
  logic [PtrBits-1:0] head_q;
  logic [CountBits-1:0] count_q;
  logic push;
  logic pop;

  assign full_o = count_q == FullCount;
  assign valid_o = count_q != '0;
  assign head_o = entries_q[head_q];
  assign count_o = count_q;
  assign push = push_i && !full_o;
  assign pop = pop_i && valid_o;

  // Stored jobs, data only, so no reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[tail_q] <= entry_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q  <= '0;
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LastPtr) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == LastPtr) ? '0 : head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount)
  else $error("tme_regs_queue: count past the depth");

  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (tail_q == head_q) == (count_q == '0 || count_q == FullCount))
  else $error("tme_regs_queue: pointers disagree with the count");

  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !pop_i |=> $stable(head_o))
  else $error("tme_regs_queue: head changed without a pop");

endmodule
