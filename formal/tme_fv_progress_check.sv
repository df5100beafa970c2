// Progress of the output stage, for the prover and the simulator
//
// Once a CTU's token is taken and its mark has arrived, the stage must release the CTU's results
// within Bound cycles in which the record sink (TREADY) and the write slave (AWREADY, WREADY) are
// ready. Cycles in which any of them stalls are not counted. Bound is 16 gather cycles plus the
// record's beats plus a fixed overhead, because the field bursts and the line updates run beside
// the record and end sooner.
module tme_fv_progress_check #(
    parameter int unsigned Bound = 200
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic stop_i,
    input logic mark_ready_i,
    input logic flowing_i,
    input logic release_i
);

  localparam int unsigned CountBits = $clog2(Bound + 2);

  logic waiting_q;
  logic marked_q;
  logic [CountBits-1:0] count_q;
  logic progress_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      marked_q <= 1'b0;
      count_q <= '0;
    end else if (stop_i || release_i) begin
      waiting_q <= 1'b0;
      marked_q <= 1'b0;
      count_q <= '0;
    end else if (take_i) begin
      waiting_q <= 1'b1;
      marked_q <= mark_ready_i;
      count_q <= '0;
    end else if (waiting_q) begin
      if (mark_ready_i) marked_q <= 1'b1;
      if ((marked_q || mark_ready_i) && flowing_i && count_q <= CountBits'(Bound)) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign progress_ok = count_q <= CountBits'(Bound);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) assert (progress_ok);
  end
`else
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);

  // CTUs released, reported for the log
  int unsigned released = 0;
  int unsigned most = 0;

  always @(posedge clk_i) begin
    if (rst_ni && waiting_q && release_i) begin
      released++;
      if (count_q > most) most = count_q;
    end
  end

  final begin
    $display("tme_fv_progress_check: %0d CTUs released, at most %0d of %0d cycles", released, most,
             Bound);
    if (released == 0) $error("tme_fv_progress_check: no CTU was released");
  end
`endif

endmodule
