// Properties of the motion-field writer tme_out_field, for the prover and the simulator
//
// Every start asks for rows_i bursts at addr_i, addr_i + stride_i and so on, each of one beat
// per EntriesPerBeat entries. We count the bursts of the CTU whose address was accepted and
// whose data has ended, and the bursts of every CTU still waiting for their response, and check
// each AW and W against them. A stop may drop the rows whose address was not yet offered, so
// once stopped only a burst already offered may still be accepted.
module tme_fv_field_check
  import tme_pkg::*;
#(
    parameter  int unsigned DataBits = 128,
    localparam int unsigned StrbBits = DataBits / 8
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start_i,
    input logic                   stop_i,
    input logic [AxiAddrBits-1:0] addr_i,
    input logic [AxiAddrBits-1:0] stride_i,
    input logic [            2:0] rows_i,
    input logic [            2:0] entries_i,
    input axi_ax_t                aw_i,
    input logic                   aw_valid_i,
    input logic                   aw_ready_i,
    input logic [   StrbBits-1:0] w_strb_i,
    input logic                   w_last_i,
    input logic                   w_valid_i,
    input logic                   w_ready_i,
    input logic                   b_valid_i,
    input logic                   b_ready_i,
    input logic [            5:0] outstanding_i,
    input logic                   idle_i
);

  localparam int unsigned EntriesPerBeat = DataBits / 128;
  localparam logic [2:0] AxSize = 3'($clog2(StrbBits));
  localparam logic [5:0] MaxOutstanding = 6'd32;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic aw_new;
  logic [2:0] beats;
  logic [StrbBits-1:0] strb_expected;

  // Current CTU
  logic [2:0] rows_q;
  logic [2:0] entries_q;
  logic [AxiAddrBits-1:0] next_addr_q;
  logic [AxiAddrBits-1:0] stride_q;
  logic stopped_q;
  logic [2:0] aw_rows_q;
  logic [2:0] w_rows_q;
  logic [2:0] w_beat_q;
  logic aw_held_q;
  axi_ax_t aw_last_q;
  logic w_held_q;
  logic [StrbBits-1:0] w_strb_q;
  logic w_last_q;

  // Responses of every CTU; the bursts of earlier CTUs have all their data
  logic [5:0] open_q;
  logic [5:0] unwritten;

  assign aw_fire = aw_valid_i && aw_ready_i;
  assign w_fire = w_valid_i && w_ready_i;
  assign b_fire = b_valid_i && b_ready_i;
  assign aw_new = aw_valid_i && !aw_held_q;
  assign unwritten = 6'(aw_rows_q - w_rows_q);
  assign beats = (EntriesPerBeat == 1) ? entries_q : (entries_q + 3'd1) >> 1;

  always_comb begin
    for (int half = 0; half < EntriesPerBeat; half++) begin
      strb_expected[16*half+:16] = (32'(EntriesPerBeat) * 32'(w_beat_q) + 32'(half) <
          32'(entries_q)) ? '1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
      entries_q <= '0;
      next_addr_q <= '0;
      stride_q <= '0;
      stopped_q <= 1'b0;
      aw_rows_q <= '0;
      w_rows_q <= '0;
      w_beat_q <= '0;
      aw_held_q <= 1'b0;
      aw_last_q <= '0;
      w_held_q <= 1'b0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
      open_q <= '0;
    end else begin
      stride_q <= stride_i;
      if (start_i) begin
        rows_q <= rows_i;
        entries_q <= entries_i;
        next_addr_q <= addr_i;
        stopped_q <= 1'b0;
        aw_rows_q <= '0;
        w_rows_q <= '0;
        w_beat_q <= '0;
      end else begin
        if (stop_i) stopped_q <= 1'b1;
        if (aw_fire) begin
          aw_rows_q   <= aw_rows_q + 1'b1;
          next_addr_q <= next_addr_q + stride_i;
        end
        if (w_fire) begin
          w_beat_q <= w_last_i ? '0 : w_beat_q + 1'b1;
          if (w_last_i) w_rows_q <= w_rows_q + 1'b1;
        end
      end
      aw_held_q <= aw_valid_i && !aw_ready_i;
      aw_last_q <= aw_i;
      w_held_q  <= w_valid_i && !w_ready_i;
      w_strb_q  <= w_strb_i;
      w_last_q  <= w_last_i;
      open_q    <= open_q + 6'(aw_fire) - 6'(b_fire);
    end
  end

  // Checked conditions
  logic aw_ok;
  logic aw_stable;
  logic aw_not_stopped;
  logic w_after_aw;
  logic w_ok;
  logic w_stable;
  logic idle_ok;
  logic count_ok;

  assign aw_ok = !aw_valid_i || aw_rows_q < rows_q && aw_i.addr == next_addr_q &&
      aw_i.len == 8'(beats - 3'd1) && aw_i.id == IdWrite && aw_i.size == AxSize &&
      aw_i.burst == AxiBurstIncr && aw_i.addr[5:0] == '0;
  assign aw_stable = !aw_held_q || aw_valid_i && aw_i == aw_last_q;
  assign aw_not_stopped = !aw_new || !stopped_q;
  assign w_after_aw = !w_valid_i || w_rows_q < aw_rows_q;
  assign w_ok = !w_valid_i || w_last_i == (w_beat_q == beats - 3'd1) && w_strb_i == strb_expected;
  assign w_stable = !w_held_q || w_valid_i && w_strb_i == w_strb_q && w_last_i == w_last_q;
  assign idle_ok = !idle_i || !aw_valid_i && !w_valid_i && w_rows_q == aw_rows_q &&
      (stopped_q ? aw_rows_q <= rows_q : aw_rows_q == rows_q);
  assign count_ok = outstanding_i == open_q && open_q <= MaxOutstanding && unwritten <= open_q;

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // What tme_out promises the writer, and a slave that answers only finished bursts
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      if (start_i) begin
        assume (idle_i && !stop_i && rows_i inside {[1 : 4]} && entries_i inside {[1 : 4]} &&
                addr_i[5:0] == '0 && stride_i[5:0] == '0);
      end
      if (!idle_i && !start_i) assume (stride_i == stride_q);
      if (b_valid_i) assume (open_q != unwritten);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (aw_ok);
      assert (aw_stable);
      assert (aw_not_stopped);
      assert (w_after_aw);
      assert (w_ok);
      assert (w_stable);
      assert (idle_ok);
      assert (count_ok);
    end
  end
`else
  // Bursts
  a_aw_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ok);

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stable);

  a_aw_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_not_stopped);

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_after_aw);

  a_w_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ok);

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stable);

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_ok);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);

  // What the proof assumes of tme_out and the slave
  a_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> idle_i && !stop_i && rows_i inside {[1 : 4]} && entries_i inside {[1 : 4]} &&
      addr_i[5:0] == '0 && stride_i[5:0] == '0);

  a_stride_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !idle_i && !start_i |-> stride_i == stride_q);

  a_b_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> open_q != unwritten);

  // Bursts checked to their last beat, so that a run without any fails
  int unsigned bursts = 0;

  always @(posedge clk_i) if (rst_ni && w_fire && w_last_i) bursts++;

  final begin
    $display("tme_fv_field_check: %0d bursts checked to their last beat", bursts);
    if (bursts == 0) $error("tme_fv_field_check: no burst was checked");
  end
`endif

endmodule
