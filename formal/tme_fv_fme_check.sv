// Progress of a refinement lane, for the prover and the simulator
//
// Once tme_fme takes a CTU it must offer it to tme_out within a fixed number of counted cycles,
// set by the job's refinement and bi-prediction flags. A cycle in which the final-prediction
// stream is held by tme_bi is not counted. The loaders must be granted every read in the cycle
// they ask, which the proof assumes and the simulator checks. With Exact the offer must come in
// exactly that cycle, since the schedule does not depend on content.
module tme_fv_fme_check
  import tme_pkg::*;
#(
    parameter int unsigned Lane = 0,
    parameter int unsigned Slots = 1,
    parameter bit Bi = 1'b0,
    parameter int unsigned CopyCycles = 173,
    parameter int unsigned RefineCycles = 9365,
    parameter int unsigned FinalCycles = 0,
    parameter int unsigned RefineFinalCycles = 0,
    parameter bit Exact = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input job_t             job_i,
    input logic             job_start_i,
    input logic             abort_i,
    input logic             tok_valid_i,
    input logic             tok_ready_i,
    input logic             out_valid_i,
    input logic             bi_valid_i,
    input logic             bi_ready_i,
    input logic [Slots-1:0] ref_rd_en_i,
    input logic [Slots-1:0] ref_rd_gnt_i,
    input logic [Slots-1:0] src_rd_en_i,
    input logic [Slots-1:0] src_rd_gnt_i
);

  localparam int unsigned CountBits = 15;

  typedef logic [CountBits-1:0] count_t;

  logic   in_job_q;
  logic   flush;
  logic   take;
  logic   held;
  logic   following_q;
  count_t count_q;
  count_t bound_q;
  count_t bound;
  logic   progress_ok;
  logic   exact_ok;
  logic   grant_ok;

  assign flush = job_start_i || abort_i;
  assign take  = tok_valid_i && tok_ready_i && in_job_q && !flush;
  assign held  = bi_valid_i && !bi_ready_i;

  // Lanes past the job's references drop their tokens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_job_q <= 1'b0;
    else if (job_start_i) in_job_q <= !abort_i && 32'(job_i.num_refs) > Lane;
    else if (abort_i) in_job_q <= 1'b0;
  end

  always_comb begin
    case ({
      job_i.refine, Bi && job_i.bi
    })
      2'b10:   bound = count_t'(RefineCycles);
      2'b01:   bound = count_t'(FinalCycles);
      2'b11:   bound = count_t'(RefineFinalCycles);
      default: bound = count_t'(CopyCycles);
    endcase
  end

  // Followed CTU and its counted cycles, so that an offer N cycles after the take is at count N
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      count_q <= '0;
      bound_q <= '0;
    end else if (flush || following_q && out_valid_i) begin
      following_q <= 1'b0;
      count_q <= '0;
    end else if (take) begin
      following_q <= 1'b1;
      count_q <= count_t'(1);
      bound_q <= bound;
    end else if (following_q && !held && count_q <= bound_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign progress_ok = !following_q || count_q <= bound_q;
  assign exact_ok = !Exact || !following_q || out_valid_i == (count_q == bound_q);
  assign grant_ok = (ref_rd_en_i & ~ref_rd_gnt_i) == '0 && (src_rd_en_i & ~src_rd_gnt_i) == '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) assume (grant_ok);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (progress_ok);
      assert (exact_ok);
    end
  end
`else
  a_refine_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);

  a_refine_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exact_ok);

  // What the proof assumes of the read ports
  a_read_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok);

  // CTUs followed to their offer, so that a run without any fails
  int unsigned refined = 0;
  int least = -1;
  int most = -1;

  always @(posedge clk_i) begin
    if (rst_ni && following_q && out_valid_i && !flush) begin
      refined++;
      if (least < 0 || int'(bound_q - count_q) < least) least = int'(bound_q - count_q);
      if (int'(bound_q - count_q) > most) most = int'(bound_q - count_q);
    end
  end

  final begin
    $display("tme_fv_fme_check: lane %0d offered %0d CTUs, %0d to %0d cycles inside the bound",
             Lane, refined, least, most);
    if (refined == 0) $error("tme_fv_fme_check: lane %0d offered no CTU", Lane);
  end
`endif

endmodule
