// Job queue, validation and the running job of the register block
//
// The head job of the queue is validated as soon as it reaches the head: its program is fetched
// from the microcode store in 16 word reads, then tme_regs_check gives the reject reason, so the
// job can start or be rejected in the cycle the engine turns idle. A matching ABORT starts a drain
// of the running job, and abort-done is reported when the drain ends or, for a write that stops
// nothing, at once. The write is judged against job_ended_i, the end as the ports see it, which
// rises up to two cycles ahead of job_end_i, so an abort that meets the last handshakes of its job
// stops nothing and the job completes.
module tme_regs_job
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned StepAddrBits = $clog2(NumPrograms * StepsPerProgram * 2),
    localparam int unsigned CountBits = $clog2(QueueDepth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_i,
    input  job_t                        stage_i,
    input  logic                        stage_metric_high_i,
    input  logic                        abort_write_i,
    input  logic                        abort_match_i,
    input  logic     [     TagBits-1:0] abort_tag_i,
    input  logic                        job_end_i,
    input  logic                        job_ended_i,
    input  logic                        abort_done_i,
    output logic                        fetch_valid_o,
    output logic     [StepAddrBits-1:0] fetch_addr_o,
    input  logic                        fetch_ready_i,
    input  logic     [            31:0] step_data_i,
    output job_t                        job_o,
    output program_t                    program_o,
    output logic                        job_start_o,
    output logic                        abort_o,
    output logic                        running_o,
    output logic                        draining_o,
    output logic                        start_o,
    output logic                        done_o,
    output logic                        reject_o,
    output logic                        abort_done_o,
    output logic                        running_next_o,
    output logic                        draining_next_o,
    output logic     [     TagBits-1:0] tag_next_o,
    output logic     [   CountBits-1:0] count_o,
    output logic     [   CountBits-1:0] count_next_o,
    output logic                        queue_full_o,
    output logic     [            31:0] reject_info_o,
    output logic     [            31:0] abort_info_o
);

  localparam int unsigned FetchBits = $clog2(StepsPerProgram * 2);

  typedef enum logic [2:0] {
    ValIdle,
    ValFetch,
    ValLast,
    ValCheck,
    ValWait,
    ValDone
  } val_state_e;

  // A queued job keeps the high bit of its metric field for validation, since job_t holds only
  // the SAD select
  typedef struct packed {
    logic metric_high;
    job_t job;
  } queued_t;

  // CTU and block counts of a job, ceil by add and shift
  function automatic job_t job_derive(job_t job);
    job_t next;
    next = job;
    next.ctu_cols = CtuColCountBits'(({1'b0, job.width} + 15'd63) >> 6);
    next.ctu_rows = CtuRowCountBits'(({1'b0, job.height} + 14'd63) >> 6);
    next.block_cols = BlockColCountBits'(({1'b0, job.width} + 15'd15) >> 4);
    next.block_rows = BlockRowCountBits'(({1'b0, job.height} + 14'd15) >> 4);
    return next;
  endfunction

  // The tile resolved from the counts, where a count of 0 runs to the picture's last column. The
  // CTU count of a job is that of its tile. Each field reads only registered fields, so the
  // function is applied in every cycle of the program fetch and settles in its first two.
  function automatic job_t tile_derive(job_t job);
    job_t next;
    logic [CtuColCountBits:0] tile_end;
    next = job;
    if (job.tile_col_count == '0) begin
      next.tile_cols = job.ctu_cols - CtuColCountBits'(job.tile_first_col);
    end else begin
      next.tile_cols = job.tile_col_count;
    end
    tile_end = (CtuColCountBits + 1)'(job.tile_first_col) + (CtuColCountBits + 1)'(job.tile_cols);
    next.tile_last_col = CtuColBits'(tile_end - 1'b1);
    next.tile_ctus = CtuCountBits'(job.tile_cols * job.ctu_rows);
    return next;
  endfunction

  // Queue
  queued_t queue_entry;
  queued_t queue_head;
  logic queue_valid;
  logic [CountBits-1:0] queue_count;

  // Validation
  val_state_e val_state_q;
  job_t cand_q;
  logic cand_metric_high_q;
  program_t cand_program_q;
  logic [FetchBits-1:0] fetch_word_q;
  logic fetch_issue;
  logic read_pending_q;
  logic [FetchBits-1:0] read_word_q;
  logic check_valid;
  logic check_done;
  reject_e check_reason;
  reject_e val_reason_q;
  logic decide;
  logic start_job;
  logic reject_job;

  // Running job and abort
  job_t job_q;
  program_t program_q;
  logic running_q;
  logic draining_q;
  logic job_start_q;
  logic job_done;
  logic drain_done;
  logic ended_q;
  logic abort_hit;
  logic abort_miss;
  logic abort_late_q;
  logic abort_q;
  logic [TagBits-1:0] reject_tag_q;
  reject_e reject_reason_q;
  logic [TagBits-1:0] abort_tag_q;
  logic abort_stopped_q;

  // Job queue
  assign queue_entry.metric_high = stage_metric_high_i;
  assign queue_entry.job = stage_i;

  tme_regs_queue #(
      .entry_t(queued_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .entry_i(queue_entry),
      .pop_i  (decide),
      .valid_o(queue_valid),
      .head_o (queue_head),
      .count_o(queue_count),
      .full_o (queue_full_o)
  );

  // Program fetch
  assign fetch_valid_o = val_state_q == ValFetch;
  assign fetch_addr_o  = {cand_q.program_index, fetch_word_q};
  assign fetch_issue   = fetch_valid_o && fetch_ready_i;

  // Head validation, ahead of the start so that a job can follow the previous one at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_state_q <= ValIdle;
      cand_q <= '0;
      cand_metric_high_q <= 1'b0;
      cand_program_q <= '0;
      fetch_word_q <= '0;
      read_pending_q <= 1'b0;
      read_word_q <= '0;
      val_reason_q <= RejNone;
    end else begin
      read_pending_q <= fetch_issue;
      if (fetch_issue) begin
        read_word_q  <= fetch_word_q;
        fetch_word_q <= fetch_word_q + 1'b1;
      end
      if (read_pending_q) begin
        if (read_word_q[0]) begin
          cand_program_q[read_word_q[3:1]][63:32] <= step_data_i;
        end else begin
          cand_program_q[read_word_q[3:1]][31:0] <= step_data_i;
        end
      end

      case (val_state_q)
        ValIdle: begin
          if (queue_valid) begin
            cand_q <= job_derive(queue_head.job);
            cand_metric_high_q <= queue_head.metric_high;
            fetch_word_q <= '0;
            val_state_q <= ValFetch;
          end
        end
        ValFetch: begin
          cand_q <= tile_derive(cand_q);
          if (fetch_issue && fetch_word_q == '1) val_state_q <= ValLast;
        end
        ValLast:  val_state_q <= ValCheck;
        ValCheck: val_state_q <= ValWait;
        ValWait: begin
          if (check_done) begin
            val_reason_q <= check_reason;
            val_state_q  <= ValDone;
          end
        end
        ValDone: begin
          if (decide) val_state_q <= ValIdle;
        end
        default:  val_state_q <= ValIdle;
      endcase
    end
  end

  assign check_valid = val_state_q == ValCheck;

  tme_regs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (check_valid),
      .job_i    (cand_q),
      .metric_i ({cand_metric_high_q, cand_q.metric_sad}),
      .program_i(cand_program_q),
      .valid_o  (check_done),
      .reason_o (check_reason)
  );

  // Hold the next start for one cycle after a job ends, because an error in its last write
  // response reaches the error capture a cycle late and a start would clear it unseen
  assign decide = (val_state_q == ValDone) && !running_q && !ended_q;
  assign start_job = decide && (val_reason_q == RejNone);
  assign reject_job = decide && (val_reason_q != RejNone);

  // Running job, abort and drain
  assign job_done = job_end_i && running_q && !draining_q;
  assign drain_done = abort_done_i && draining_q;
  assign abort_hit = abort_write_i && abort_match_i && !job_ended_i;
  assign abort_miss = abort_write_i && !draining_q && !abort_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      draining_q <= 1'b0;
      ended_q <= 1'b0;
      job_start_q <= 1'b0;
      abort_late_q <= 1'b0;
      abort_q <= 1'b0;
      job_q <= '0;
      program_q <= '0;
    end else begin
      job_start_q  <= start_job;
      ended_q <= job_done || drain_done;
      abort_late_q <= abort_hit && job_start_q;
      abort_q <= (abort_hit && !job_start_q) || abort_late_q;
      if (start_job) begin
        running_q <= 1'b1;
        job_q <= cand_q;
        program_q <= cand_program_q;
      end
      if (abort_hit) draining_q <= 1'b1;
      if (job_done || drain_done) begin
        running_q  <= 1'b0;
        draining_q <= 1'b0;
      end
    end
  end

  // Reject and abort reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_tag_q <= '0;
      reject_reason_q <= RejNone;
      abort_tag_q <= '0;
      abort_stopped_q <= 1'b0;
    end else begin
      if (reject_job) begin
        reject_tag_q <= cand_q.tag;
        reject_reason_q <= val_reason_q;
      end
      if (abort_miss) begin
        abort_tag_q <= abort_tag_i;
        abort_stopped_q <= 1'b0;
      end else if (drain_done) begin
        abort_tag_q <= job_q.tag;
        abort_stopped_q <= 1'b1;
      end
    end
  end

  assign job_o = job_q;
  assign program_o = program_q;
  assign job_start_o = job_start_q;
  // The abort pulse comes from an APB write and reaches every unit, so it leaves from a register,
  // which starts the drain a cycle after the write. An abort that meets the start pulse is passed
  // on a cycle later still.
  assign abort_o = abort_q;
  assign running_o = running_q;
  assign draining_o = draining_q;
  assign start_o = start_job;
  assign done_o = job_done;
  assign reject_o = reject_job;
  assign abort_done_o = abort_miss || drain_done;
  assign count_o = queue_count;
  assign reject_info_o = {12'b0, reject_reason_q, reject_tag_q};
  assign abort_info_o = {15'b0, abort_stopped_q, abort_tag_q};

  // State that an APB access in its setup phase will meet
  assign running_next_o = start_job || (running_q && !job_done && !drain_done);
  assign draining_next_o = draining_q && !drain_done;
  assign tag_next_o = start_job ? cand_q.tag : job_q.tag;
  assign count_next_o = queue_count - CountBits'(decide);

  // Assertions
  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_o |-> running_q && !abort_o)
  else $error("tme_regs_job: job start while not busy");

  a_abort_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort_o |-> running_q && draining_q)
  else $error("tme_regs_job: abort with no running job");

  a_end_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_i |-> job_ended_i)
  else $error("tme_regs_job: job end that the ports did not see");

  a_drain_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q |-> running_q)
  else $error("tme_regs_job: drain without a job");

  a_fetch_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q != ValIdle |-> queue_valid)
  else $error("tme_regs_job: validation without a head job");

  logic tile_settled;
  assign tile_settled = cand_q == tile_derive(cand_q);

  a_tile_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_state_q == ValCheck |-> tile_settled)
  else $error("tme_regs_job: tile fields not settled at the check");

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !queue_full_o)
  else $error("tme_regs_job: push into a full queue");

endmodule
