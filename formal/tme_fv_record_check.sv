// Properties of the records of tme_out, for the prover and the simulator
//
// Every token taken in a job gives exactly one record of RecordBeats beats, TLAST on the last,
// and records leave in token order with the token's CTU in the first header beat. One token,
// picked as it is taken, is followed with the number of records still owed ahead of it. An abort
// lets a record whose first beat was offered run to its end and offers no other, so after an
// abort records may be missing but never extra. Tokens outside a job are taken and dropped. Only handshakes and counts are checked, so
// entries added to the record body leave the properties unchanged.
module tme_fv_record_check
  import tme_pkg::*;
#(
    parameter int unsigned RecordBeats = 172
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start_i,
    input logic                  abort_i,
    input logic                  tok_valid_i,
    input logic                  tok_ready_i,
    input ctu_token_t            tok_i,
    input logic                  tvalid_i,
    input logic                  tready_i,
    input logic                  tlast_i,
    input logic [RecordBits-1:0] tdata_i,
    input logic                  job_end_i
);

  localparam int unsigned BeatBits = $clog2(RecordBeats);
  localparam int unsigned OwedBits = 4;

  typedef logic [OwedBits-1:0] owed_t;

  logic pick;
  logic in_job_q;
  logic aborted_q;
  logic last_taken_q;
  logic take;
  logic beat;
  logic record_end;
  logic first_beat;
  logic [BeatBits-1:0] beat_q;
  logic offered_q;
  owed_t owed_q;
  logic tracked_q;
  logic [CtuColBits-1:0] tracked_x_q;
  logic [CtuRowBits-1:0] tracked_y_q;
  owed_t ahead_q;

`ifndef FORMAL
  always @(negedge clk_i) pick <= 1'($urandom_range(3) == 0);
`endif

  assign take = in_job_q && !abort_i && tok_valid_i && tok_ready_i;
  assign beat = tvalid_i && tready_i;
  assign record_end = beat && tlast_i;
  assign first_beat = beat_q == '0;

  // Job, owed records and the followed token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      aborted_q <= 1'b0;
      last_taken_q <= 1'b0;
      beat_q <= '0;
      offered_q <= 1'b0;
      owed_q <= '0;
      tracked_q <= 1'b0;
      tracked_x_q <= '0;
      tracked_y_q <= '0;
      ahead_q <= '0;
    end else begin
      if (beat) beat_q <= tlast_i ? '0 : beat_q + 1'b1;
      offered_q <= tvalid_i && !tready_i && first_beat;
      if (job_start_i) begin
        in_job_q  <= !abort_i;
        aborted_q <= abort_i;
        last_taken_q <= 1'b0;
        owed_q    <= '0;
        tracked_q <= 1'b0;
      end else begin
        if (abort_i || job_end_i) in_job_q <= 1'b0;
        if (take && tok_i.last_col && tok_i.last_row) last_taken_q <= 1'b1;
        if (abort_i) begin
          aborted_q <= 1'b1;
          tracked_q <= 1'b0;
        end
        owed_q <= owed_q + owed_t'(take) - owed_t'(record_end && owed_q != '0);
        if (tracked_q && record_end) begin
          if (ahead_q == '0) tracked_q <= 1'b0;
          else ahead_q <= ahead_q - 1'b1;
        end else if (!tracked_q && take && pick && !aborted_q) begin
          tracked_q   <= 1'b1;
          tracked_x_q <= tok_i.ctu_x;
          tracked_y_q <= tok_i.ctu_y;
          ahead_q     <= owed_q - owed_t'(record_end && owed_q != '0);
        end
      end
    end
  end

  // Checked conditions
  logic owed_ok;
  logic length_ok;
  logic order_ok;
  logic end_ok;
  logic abort_ok;
  logic env_ok;

  assign owed_ok = !(tvalid_i && first_beat && !offered_q) || owed_q != '0;
  assign length_ok = !beat || tlast_i == (beat_q == BeatBits'(RecordBeats - 1));
  assign order_ok = !(tracked_q && ahead_q == '0 && tvalid_i && first_beat) ||
      tdata_i[7:0] == 8'(tracked_x_q) && tdata_i[15:8] == 8'(tracked_y_q);
  assign end_ok = !job_end_i || !aborted_q && owed_q == owed_t'(record_end) && first_beat == !beat;
  assign abort_ok = !(aborted_q && tvalid_i && first_beat) || offered_q;

  // What the proof assumes: no token follows the last CTU of a job
  assign env_ok = !(tok_valid_i && in_job_q && last_taken_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (env_ok);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (owed_ok);
      assert (length_ok);
      assert (order_ok);
      assert (end_ok);
      assert (abort_ok);
      assert (!tracked_q || ahead_q < owed_q);
    end
  end
`else
  a_record_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_ok);

  a_record_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_ok);

  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);

  a_job_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok);

  a_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_ok);

  // What the proof assumes of the units around the output stage
  a_owed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q != '1);

  a_no_token_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  // Tokens followed to their record, so that a run without any fails
  int unsigned checks = 0;

  always @(posedge clk_i) if (rst_ni && tracked_q && ahead_q == '0 && record_end) checks++;

  final begin
    $display("tme_fv_record_check: %0d tokens followed to their record", checks);
    if (checks == 0) $error("tme_fv_record_check: no token was followed to its record");
  end
`endif

endmodule
