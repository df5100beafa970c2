// Flop FIFO with valid/ready on both sides
//
// Entries are written at the write pointer and read straight from the flops at the read pointer,
// so data written in one cycle can leave in the next. The ready output depends only on the count,
// never on out_ready_i, so chains of FIFOs have no combinational path through them. A clear
// empties the FIFO and drops a push of the same cycle; an abort uses it, and while it is high
// the producer may withdraw a stalled input.
module tme_fifo #(
    parameter  type         T         = logic,
    parameter  int unsigned Depth     = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  T                     in_data_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrBits-1:0] LastPtr = PtrBits'(Depth - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  T storage_q[Depth];
  logic [PtrBits-1:0] write_ptr_q;
  logic [PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = count_q != FullCount;
  assign out_valid_o = count_q != '0;
  assign out_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Checks
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, in_valid_i, out_ready_i}
  ))
  else $error("tme_fifo: unknown valid or ready");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < FullCount)
  else $error("tme_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("tme_fifo: pop from an empty FIFO");

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o && !clear_i |=> clear_i || in_valid_i && $stable(
      in_data_i
  ))
  else $error("tme_fifo: input dropped or changed while stalled");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !clear_i |=> clear_i || out_valid_o && $stable(
      out_data_o
  ))
  else $error("tme_fifo: output dropped or changed while stalled");

endmodule
