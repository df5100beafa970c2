// Job statistics and error capture of the register block
//
// We count the cycles, marked records and budget-stopped records of the running job and publish
// them together when it completes, so an aborted or rejected job leaves the last figures alone.
// The first error response of a job is kept from its start edge until the next start edge. The
// read engine and the field writer both report an error a cycle after its response, so a read and
// a write error of one cycle meet here, and the read is taken. Because of that cycle, a report is
// still taken in the cycle after the job's done edge, when the last write response can arrive.
module tme_regs_stats
  import tme_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      running_i,
    input  logic                      done_i,
    input  logic        [TagBits-1:0] tag_i,
    input  logic                      marked_i,
    input  logic                      budget_stop_i,
    input  logic                      rd_err_valid_i,
    input  err_report_t               rd_err_i,
    input  logic                      wr_err_valid_i,
    input  err_report_t               wr_err_i,
    output logic        [       31:0] done_info_o,
    output logic        [       31:0] cycles_o,
    output logic        [       31:0] budget_info_o,
    output logic        [       31:0] err_addr_o,
    output logic        [       31:0] err_info_o
);

  localparam int unsigned CountBits = 16;
  localparam int unsigned CycleBits = 32;

  // Running counts
  logic [CountBits-1:0] marked_count_q;
  logic [CountBits-1:0] marked_total;
  logic [CountBits-1:0] budget_count_q;
  logic [CountBits-1:0] budget_total;
  logic [CycleBits-1:0] cycle_count_q;
  logic [CycleBits-1:0] cycle_total;

  // Figures of the last completed job
  logic [TagBits-1:0] done_tag_q;
  logic [CountBits-1:0] done_marked_q;
  logic [CountBits-1:0] done_budget_q;
  logic [CycleBits-1:0] done_cycles_q;

  // First error
  logic err_valid;
  err_report_t err;
  logic err_captured_q;
  logic err_open;
  logic ended_q;
  err_report_t err_q;
  logic [TagBits-1:0] err_tag_q;

  // Saturating counts, including an event of the cycle in which the job completes
  assign marked_total = (marked_i && marked_count_q != '1) ? marked_count_q + 1'b1 : marked_count_q;
  assign budget_total = (budget_stop_i && budget_count_q != '1) ? budget_count_q + 1'b1 :
      budget_count_q;
  assign cycle_total = (cycle_count_q != '1) ? cycle_count_q + 1'b1 : cycle_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_count_q <= '0;
      budget_count_q <= '0;
      cycle_count_q  <= '0;
    end else if (start_i) begin
      marked_count_q <= '0;
      budget_count_q <= '0;
      cycle_count_q  <= '0;
    end else if (running_i) begin
      marked_count_q <= marked_total;
      budget_count_q <= budget_total;
      cycle_count_q  <= cycle_total;
    end
  end

  // The cycle count at the done edge is the number of edges since the start edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_tag_q <= '0;
      done_marked_q <= '0;
      done_budget_q <= '0;
      done_cycles_q <= '0;
    end else if (done_i) begin
      done_tag_q <= tag_i;
      done_marked_q <= marked_total;
      done_budget_q <= budget_total;
      done_cycles_q <= cycle_total;
    end
  end

  // Error capture
  assign err_valid = rd_err_valid_i || wr_err_valid_i;
  assign err = rd_err_valid_i ? rd_err_i : wr_err_i;
  assign err_open = running_i || ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= done_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_captured_q <= 1'b0;
      err_q <= '0;
      err_tag_q <= '0;
    end else if (start_i) begin
      err_captured_q <= 1'b0;
      err_q <= '0;
      err_tag_q <= '0;
    end else if (err_open && err_valid && !err_captured_q) begin
      err_captured_q <= 1'b1;
      err_q <= err;
      err_tag_q <= tag_i;
    end
  end

  assign done_info_o = {done_marked_q, done_tag_q};
  assign cycles_o = done_cycles_q;
  assign budget_info_o = 32'(done_budget_q);
  assign err_addr_o = err_q.addr;
  assign err_info_o = {err_tag_q, 10'b0, err_q.resp, err_q.stream, err_captured_q};

  // Assertions
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_i)
  else $error("tme_regs_stats: job start while a job runs");

  a_done_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> running_i)
  else $error("tme_regs_stats: job done with no job running");

  a_err_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_err_valid_i |-> rd_err_i.resp inside {AxiRespSlverr, AxiRespDecerr})
  else $error("tme_regs_stats: read error report with an OKAY response");

  a_err_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_err_valid_i |-> wr_err_i.stream == ErrFieldOut)
  else $error("tme_regs_stats: write error report of a read stream");

  a_err_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err_captured_q && !start_i |=> err_captured_q && $stable(
      err_q
  ))
  else $error("tme_regs_stats: captured error changed within its job");

endmodule
