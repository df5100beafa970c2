// Cover points of the test plan, sampled from the ports and the job registers written over APB
module tme_tb_cover
  import tme_pkg::*;
  import tme_tb_pkg::*;
#(
    parameter type axi_req_t = axi128_req_t,
    parameter type axi_rsp_t = axi128_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,
    input rec_req_t rec_req_i,
    input rec_rsp_t rec_rsp_i
);

  localparam int unsigned RegJobFme = 'h084;
  localparam int unsigned RegJobTileWord = 'h088;
  localparam int unsigned BiFirstBeat = 3 + TbCfg.Lanes * TbCfg.PusPerLane;

  // With the port quiet, the search of a CTU ends within its budget plus the drain candidates
  // and the array loads, for which we allow this many cycles
  localparam int unsigned SearchMargin = 512;

  // Cover point values
  typedef enum int unsigned {
    CornerBottomRowOutside,
    CornerFourOffset,
    CornerFlatTies,
    CornerNoiseTies,
    CornerStripErrorRecovered,
    CornerBudgetOverrun,
    CornerFirstFrameNoField
  } corner_e;

  typedef enum int unsigned {
    StopLane0Partial,
    StopLane0Drained,
    StopLane1
  } stop_e;

  typedef enum int unsigned {
    ErrorSource,
    ErrorQp,
    ErrorStripL0,
    ErrorStripL1,
    ErrorField,
    ErrorWrite
  } error_e;

  typedef enum int unsigned {
    TileLeft,
    TileMiddle,
    TileRight,
    TileOneColumn
  } tile_e;

  typedef enum int unsigned {
    BusSplit4k,
    BusQueueFull
  } bus_e;

  typedef enum int unsigned {
    AbortIdle,
    AbortFetch,
    AbortSearch,
    AbortRefinement,
    AbortOutput,
    AbortOtherTag
  } abort_e;

  typedef enum int unsigned {
    ResultDepth8,
    ResultDepth10,
    ResultMetricSatd,
    ResultMetricSad,
    ResultBiValid,
    ResultAmpUp,
    ResultAmpDown,
    ResultAmpLeft,
    ResultAmpRight
  } result_e;

  covergroup cg_corner with function sample (corner_e point);
    coverpoint point {
      bins bottom_row_outside = {CornerBottomRowOutside};
      bins four_offset = {CornerFourOffset};
      bins flat_ties = {CornerFlatTies};
      bins noise_ties = {CornerNoiseTies};
      bins strip_error_recovered = {CornerStripErrorRecovered};
      bins budget_overrun = {CornerBudgetOverrun};
      bins first_frame_no_field = {CornerFirstFrameNoField};
    }
  endgroup

  covergroup cg_stop with function sample (stop_e point);
    coverpoint point {
      bins lane0_partial = {StopLane0Partial};
      bins lane0_drained = {StopLane0Drained};
`ifdef TME_BUILD_LARGE
      bins lane1 = {StopLane1};
`endif
    }
  endgroup

  covergroup cg_error with function sample (error_e point);
    coverpoint point {
      bins source = {ErrorSource};
      bins qp = {ErrorQp};
      bins strip_l0 = {ErrorStripL0};
`ifdef TME_BUILD_LARGE
      bins strip_l1 = {ErrorStripL1};
`endif
      bins field = {ErrorField};
      bins write = {ErrorWrite};
    }
  endgroup

  covergroup cg_tile with function sample (tile_e point);
    coverpoint point {
      bins left = {TileLeft};
      bins middle = {TileMiddle};
      bins right = {TileRight};
      bins one_column = {TileOneColumn};
    }
  endgroup

  covergroup cg_bus with function sample (bus_e point);
    coverpoint point {
`ifdef TME_BUILD_LARGE
      bins split_4k = {BusSplit4k};
`endif
      bins queue_full = {BusQueueFull};
    }
  endgroup

  covergroup cg_abort with function sample (abort_e point);
    coverpoint point {
      bins idle = {AbortIdle};
      bins fetch = {AbortFetch};
      bins search = {AbortSearch};
      bins refinement = {AbortRefinement};
      bins record_out = {AbortOutput};
      bins other_tag = {AbortOtherTag};
    }
  endgroup

  covergroup cg_result with function sample (result_e point);
    coverpoint point {
      bins depth_8 = {ResultDepth8};
      bins metric_satd = {ResultMetricSatd};
      bins metric_sad = {ResultMetricSad};
`ifdef TME_BUILD_LARGE
      bins depth_10 = {ResultDepth10};
      bins bi_valid = {ResultBiValid};
      bins amp_2NxnU = {ResultAmpUp};
      bins amp_2NxnD = {ResultAmpDown};
      bins amp_nLx2N = {ResultAmpLeft};
      bins amp_nRx2N = {ResultAmpRight};
`endif
    }
  endgroup

  cg_corner corner_cg = new();
  cg_stop stop_cg = new();
  cg_error error_cg = new();
  cg_tile tile_cg = new();
  cg_bus bus_cg = new();
  cg_abort abort_cg = new();
  cg_result result_cg = new();

  // Jobs as pushed over APB
  typedef struct {
    int unsigned tag;
    int unsigned width;
    int unsigned height;
    bit bit10;
    bit temporal;
    bit refine;
    int unsigned metric;
    int unsigned budget;
    int unsigned src_base;
    int unsigned src_stride;
    int unsigned qp_base;
    int unsigned qp_stride;
    bit four_offset;
    bit temporal_source;
    bit flat_ties;
    bit noise_ties;
    int unsigned records;
    bit strip_marked;
    int unsigned tile_first;
    int unsigned tile_cols;
    int unsigned ctu_cols;
  } job_t;

  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned bytes;
  } burst_t;

  logic [31:0] staging[int unsigned];
  logic [31:0] step_words[int unsigned];
  job_t jobs[$];
  pu_geom_t pus[$];
  burst_t reads[1<<AxiIdBits][$];
  burst_t last_ar;
  bit last_ar_valid;
  int unsigned reads_open;
  int unsigned writes_open;
  longint cycle;
  longint last_read_cycle;
  logic [127:0] beats[$];
  int unsigned jobs_ended;
  bit abort_pending;
  int unsigned abort_tag;
  abort_e abort_stage;
  bit abort_idle;

  initial build_pu_table(pus);

  function automatic int find_job(int unsigned tag);
    for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic int unsigned reg_value(int unsigned offset);
    return staging.exists(offset) ? staging[offset] : 0;
  endfunction

  function automatic int unsigned sample_at(int unsigned base, int unsigned stride, bit bit10,
                                            int unsigned x, int unsigned y);
    int unsigned addr = base + y * stride + x * (bit10 ? 2 : 1);
    if (bit10) return tb_mem_read8(addr) | ((tb_mem_read8(addr + 1) & 3) << 8);
    return tb_mem_read8(addr);
  endfunction

  // Whether every truncated sample of a picture is equal, and every full sample
  function automatic void picture_levels(int unsigned base, int unsigned stride, bit bit10,
                                         int unsigned width, int unsigned height,
                                         output bit trunc_flat, output bit flat);
    int unsigned shift = bit10 ? 5 : 3;
    int unsigned first = sample_at(base, stride, bit10, 0, 0);
    trunc_flat = 1;
    flat = 1;
    for (int unsigned y = 0; y < height && trunc_flat; y++) begin
      for (int unsigned x = 0; x < width && trunc_flat; x++) begin
        int unsigned value = sample_at(base, stride, bit10, x, y);
        if (value != first) flat = 0;
        if ((value >> shift) != (first >> shift)) trunc_flat = 0;
      end
    end
  endfunction

  // Job registers at a push
  function automatic job_t pushed_job();
    job_t job;
    logic [31:0] size = reg_value(RegJobSize);
    logic [31:0] ctrl = reg_value(RegJobCtrl);
    logic [3:0] phases[8];
    bit src_trunc_flat;
    bit src_flat;
    bit ref_trunc_flat;
    bit ref_flat;
    job.tag = ctrl[31:16];
    job.width = size[13:0];
    job.height = size[28:16];
    job.bit10 = ctrl[0];
    job.temporal = ctrl[3];
    job.refine = ctrl[4];
    job.metric = reg_value(RegJobFme) & 3;
    job.budget = reg_value(RegJobBudget) & ((1 << BudgetBits) - 1);
    job.src_base = reg_value(RegSrcBase);
    job.src_stride = reg_value(RegSrcStride);
    job.qp_base = reg_value(RegQpBase);
    job.qp_stride = reg_value(RegQpStride);
    job.ctu_cols = (job.width + 63) / 64;
    job.tile_first = reg_value(RegJobTileWord) & 'h7F;
    job.tile_cols = (reg_value(RegJobTileWord) >> 16) & 'hFF;
    if (job.tile_cols == 0) job.tile_cols = job.ctu_cols - job.tile_first;

    // Program as it stands in the microcode store
    foreach (phases[i]) phases[i] = '0;
    for (int unsigned s = 0; s < StepsPerProgram; s++) begin
      int unsigned address = RegStep + 64 * ctrl[11:8] + 8 * s;
      logic [31:0] low = step_words.exists(address) ? step_words[address] : '0;
      if (low[2:0] == SrcTemporal) job.temporal_source = 1;
      if (low[5:4] == 2) phases[low[2:0]][{low[8], low[16]}] = 1'b1;
      if (low[3]) break;
    end
    foreach (phases[i]) if (phases[i] == 4'hF) job.four_offset = 1;

    // Content in which every candidate of a lane ties
    if (job.width > 0 && job.height > 0) begin
      picture_levels(job.src_base, job.src_stride, job.bit10, job.width, job.height,
                     src_trunc_flat, src_flat);
      picture_levels(reg_value(RegRef0Base), reg_value(RegRef0Stride), job.bit10, job.width,
                     job.height, ref_trunc_flat, ref_flat);
      job.flat_ties = src_trunc_flat && ref_trunc_flat && src_flat && ref_flat;
      job.noise_ties = src_trunc_flat && ref_trunc_flat && !(src_flat && ref_flat);
    end
    return job;
  endfunction

  // Stage of the running job that an abort meets, in order of precedence: a record offered,
  // a read outstanding, else the block computes on data it holds
  function automatic abort_e abort_stage_now(int unsigned tag);
    int index = find_job(tag);
    if (rec_req_i.tvalid || beats.size() > 0) return AbortOutput;
    if (reads_open > 0 || axi_req_i.ar_valid) return AbortFetch;
    if (index >= 0 && jobs[index].records == jobs[index].tile_cols *
        ((jobs[index].height + 63) / 64)) begin
      return AbortOutput;
    end
    if (index >= 0 && jobs[index].refine &&
        cycle - last_read_cycle > longint'(jobs[index].budget) + SearchMargin) begin
      return AbortRefinement;
    end
    return AbortSearch;
  endfunction

  // APB accesses
  function automatic void apb_access();
    int unsigned addr = apb_req_i.paddr;
    if (apb_req_i.pwrite && !apb_rsp_i.pslverr) begin
      if (addr >= RegJobSize && addr <= RegJobTileWord) staging[addr] = apb_req_i.pwdata;
      if (addr >= RegStep) step_words[addr] = apb_req_i.pwdata;
      if (addr == RegPush) jobs.push_back(pushed_job());
      if (addr == RegAbort) begin
        abort_pending = 1;
        abort_tag = apb_req_i.pwdata[15:0];
        abort_stage = abort_stage_now(abort_tag);
        abort_idle = jobs_ended == jobs.size() && reads_open == 0 && writes_open == 0 &&
            !rec_req_i.tvalid && beats.size() == 0;
      end
    end
    if (apb_req_i.pwrite && apb_rsp_i.pslverr && addr == RegPush) bus_cg.sample(BusQueueFull);

    // The outcome of an abort is read back from ABORT_INFO
    if (!apb_req_i.pwrite && addr == RegAbortInfo && abort_pending &&
        apb_rsp_i.prdata[15:0] == abort_tag) begin
      abort_pending = 0;
      if (apb_rsp_i.prdata[16]) begin
        abort_cg.sample(abort_stage);
        jobs_ended++;
      end else begin
        abort_cg.sample(abort_idle ? AbortIdle : AbortOtherTag);
      end
    end
  endfunction

  // One record
  function automatic void record_done();
    header_t header = decode_header(beats[0]);
    int index = find_job(header.tag);
    job_t job;
    if (index < 0) return;
    job = jobs[index];
    jobs[index].records++;

    // Tiles that leave part of the picture out, once per job
    if (job.records == 0 && job.tile_cols < job.ctu_cols) begin
      if (job.tile_first == 0) tile_cg.sample(TileLeft);
      else if (job.tile_first + job.tile_cols == job.ctu_cols) tile_cg.sample(TileRight);
      else tile_cg.sample(TileMiddle);
      if (job.tile_cols == 1) tile_cg.sample(TileOneColumn);
    end
    if (header.last_pic) jobs_ended++;
    result_cg.sample(job.bit10 ? ResultDepth10 : ResultDepth8);
    if (header.refine) result_cg.sample(job.metric == MetricSad ? ResultMetricSad : ResultMetricSatd);
    if (header.budget_stop[0]) begin
      stop_cg.sample(header.cycles[0] == 0 ? StopLane0Drained : StopLane0Partial);
      corner_cg.sample(CornerBudgetOverrun);
    end
    if (header.budget_stop[1]) stop_cg.sample(StopLane1);
    if (job.four_offset && !header.marked) corner_cg.sample(CornerFourOffset);
    if (job.flat_ties) corner_cg.sample(CornerFlatTies);
    if (job.noise_ties) corner_cg.sample(CornerNoiseTies);
    if (job.temporal_source && !job.temporal && !header.marked) begin
      corner_cg.sample(CornerFirstFrameNoField);
    end
    if (header.strip_err) jobs[index].strip_marked = 1;
    else if (job.strip_marked && !header.marked) corner_cg.sample(CornerStripErrorRecovered);

    // Lane entries
    for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++) begin
      for (int unsigned p = 0; p < TbCfg.PusPerLane; p++) begin
        entry_fields_t entry = decode_entry(beats[3+lane*TbCfg.PusPerLane+p]);
        if (!entry.valid) continue;
        if (job.height == 1080 && header.cy == (job.height + 63) / 64 - 1 &&
            int'(64 * header.cy + pus[p].y) + (entry.mv_y >>> 2) >= int'(job.height)) begin
          corner_cg.sample(CornerBottomRowOutside);
        end
        if (entry.refined) begin
          case (pus[p].shape)
            5, 6: result_cg.sample(ResultAmpUp);
            7, 8: result_cg.sample(ResultAmpDown);
            9, 10: result_cg.sample(ResultAmpLeft);
            11, 12: result_cg.sample(ResultAmpRight);
            default: ;
          endcase
        end
      end
    end

    // Bi-prediction entries
    for (int unsigned b = BiFirstBeat; b < TbCfg.RecordBeats; b++) begin
      if (decode_entry(beats[b]).valid) result_cg.sample(ResultBiValid);
    end
  endfunction

  // Read bursts and their responses
  function automatic void read_response();
    int unsigned id = axi_rsp_i.r.id;
    burst_t burst;
    last_read_cycle = cycle;
    if (reads[id].size() == 0) return;
    burst = reads[id][0];
    if (axi_rsp_i.r.resp[1]) begin
      case (id)
        IdSource: begin
          bit qp = 0;
          foreach (jobs[i]) begin
            if (burst.addr >= jobs[i].qp_base &&
                burst.addr < jobs[i].qp_base + (jobs[i].height + 63) / 64 * jobs[i].qp_stride) begin
              qp = 1;
            end
          end
          error_cg.sample(qp ? ErrorQp : ErrorSource);
        end
        IdStripL0: error_cg.sample(ErrorStripL0);
        IdStripL1: error_cg.sample(ErrorStripL1);
        IdField: error_cg.sample(ErrorField);
        default: ;
      endcase
    end
    if (axi_rsp_i.r.last) begin
      void'(reads[id].pop_front());
      reads_open--;
    end
  endfunction

  // A row split at 4 KB is two bursts issued back to back on one ID
  function automatic void read_request();
    burst_t burst;
    burst.id = axi_req_i.ar.id;
    burst.addr = axi_req_i.ar.addr;
    burst.bytes = (axi_req_i.ar.len + 1) * BusBytes;
    if (last_ar_valid && last_ar.id == burst.id && last_ar.addr + last_ar.bytes == burst.addr &&
        burst.addr % 4096 == 0 && last_ar.bytes + burst.bytes <= StripCols * 2) begin
      bus_cg.sample(BusSplit4k);
    end
    last_ar = burst;
    last_ar_valid = 1;
    reads[burst.id].push_back(burst);
    reads_open++;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (reads[i]) reads[i].delete();
      staging.delete();
      step_words.delete();
      jobs.delete();
      beats.delete();
      reads_open = 0;
      writes_open = 0;
      jobs_ended = 0;
      last_ar_valid = 0;
      abort_pending = 0;
      cycle = 0;
    end else begin
      cycle++;
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) apb_access();
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) read_request();
      if (axi_rsp_i.r_valid && axi_req_i.r_ready) read_response();
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) writes_open++;
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        writes_open--;
        if (axi_rsp_i.b.resp[1]) error_cg.sample(ErrorWrite);
      end
      if (rec_req_i.tvalid && rec_rsp_i.tready) begin
        beats.push_back(rec_req_i.tdata);
        if (rec_req_i.tlast) begin
          if (beats.size() == TbCfg.RecordBeats) record_done();
          beats.delete();
        end
      end
    end
  end

endmodule
