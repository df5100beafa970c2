// Fetch stage and reference windows. We fetch the source, QP, motion field
// and new strips of each CTU of the tile in tile scan, into landing space that is
// reserved before every request: the source buffers and, per lane, the
// full-precision ring and the H ring of tme_hv. Every beat that lands is also
// sent to the lane's tme_hv. A CTU gets its fetch token once its search window
// has landed, and its mark once its refinement window has, so tokens and
// marks alternate and a CTU's mark is always settled before the next token.
module tme_win
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t job_i,
    input logic job_start_i,
    input logic abort_i,

    output logic     [RdStreams-1:0] rd_req_valid_o,
    input  logic     [RdStreams-1:0] rd_req_ready_i,
    output rd_req_t  [RdStreams-1:0] rd_req_o,
    input  logic     [RdStreams-1:0] rd_beat_valid_i,
    input  rd_beat_t                 rd_beat_i,

    output logic        fetch_valid_o,
    input  logic        fetch_ready_i,
    output fetch_info_t fetch_o,

    output logic  mark_valid_o,
    output mark_t mark_o,

    output logic     [Cfg.Lanes-1:0] hv_beat_valid_o,
    output hv_beat_t                 hv_beat_o,

    input logic search_done_i,
    input logic refine_done_i,
    input logic window_done_i,

    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_next_en_i,
    input logic signed [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] fme_next_x_i,
    input logic signed [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] fme_next_y_i,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_ref_en_i,
    input logic signed [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] fme_ref_x_i,
    input logic signed [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][13:0] fme_ref_y_i,
    input logic [Cfg.Lanes-1:0][CtuRowBits-1:0] fme_ctu_y_i,
    output logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_ref_gnt_o,
    output logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][15:0][Cfg.SampleBits-1:0] fme_ref_data_o,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_src_next_en_i,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] fme_src_next_y_i,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_src_en_i,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] fme_src_x_i,
    input logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][5:0] fme_src_y_i,
    input logic fme_src_buffer_i,
    output logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0] fme_src_gnt_o,
    output logic [Cfg.Lanes-1:0][Cfg.FmeRate/64-1:0][7:0][Cfg.SampleBits-1:0] fme_src_data_o,

    output logic idle_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned FmeSlots = Cfg.FmeRate / 64;
  localparam int unsigned SlotBits = $clog2(Cfg.FullSlots);
  localparam int unsigned RowBits = $clog2(full_rows(Cfg));
  localparam int unsigned SrcReaders = Lanes * FmeSlots;
  localparam int unsigned StreamSource = 0;
  localparam int unsigned StreamField = 3;

  logic running_q;
  logic stop;
  logic [Lanes-1:0] lane_enabled;

  assign stop = abort_i && running_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) lane_enabled[lane] = lane < int'(job_i.num_refs);
  end

  // Returning beats, registered once
  logic [RdStreams-1:0] beat_valid_q;
  rd_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= (running_q && !abort_i && !job_start_i) ? rd_beat_valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rd_beat_valid_i) beat_q <= rd_beat_i;
  end

  // Source, QP and field
  logic buffer_free;
  logic src_alloc;
  logic [CtuColBits-1:0] src_alloc_x;
  logic [CtuRowBits-1:0] src_alloc_y;
  logic src_alloc_buffer_q;
  logic no_field;
  logic no_field_buffer;
  logic fetch_done;
  logic [1:0] buffer_ready;
  logic [1:0] buffer_src_err;
  logic [1:0] buffer_field_err;
  logic [1:0][5:0] buffer_qp;
  temporal_t [1:0][NumUnits-1:0] buffer_temporal;
  logic [1:0][CtuColBits-1:0] buffer_ctu_x;
  logic [1:0][CtuRowBits-1:0] buffer_ctu_y;
  logic [SrcReaders-1:0][CtuSize-1:0][Cfg.SampleBits-1:0] src_read_data;
  logic [SrcReaders-1:0] src_next;
  logic [SrcReaders-1:0][5:0] src_next_row;
  logic [SrcReaders-1:0] src_read;
  logic [SrcReaders-1:0][5:0] src_read_row;
  logic [SrcReaders-1:0] src_read_gnt;

  tme_win_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (job_start_i),
      .stop_i           (stop),
      .job_i            (job_i),
      .buffer_free_i    (buffer_free),
      .alloc_o          (src_alloc),
      .alloc_ctu_x_o    (src_alloc_x),
      .alloc_ctu_y_o    (src_alloc_y),
      .no_field_o       (no_field),
      .no_field_buffer_o(no_field_buffer),
      .src_valid_o      (rd_req_valid_o[StreamSource]),
      .src_ready_i      (rd_req_ready_i[StreamSource]),
      .src_o            (rd_req_o[StreamSource]),
      .field_valid_o    (rd_req_valid_o[StreamField]),
      .field_ready_i    (rd_req_ready_i[StreamField]),
      .field_o          (rd_req_o[StreamField]),
      .done_o           (fetch_done)
  );

  tme_win_src #(
      .Cfg    (Cfg),
      .Readers(SrcReaders)
  ) u_src (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start_i),
      .width_i          (job_i.width),
      .bit10_i          (job_i.bit10),
      .block_cols_i     (job_i.block_cols),
      .alloc_i          (src_alloc),
      .alloc_buffer_i   (src_alloc_buffer_q),
      .alloc_ctu_x_i    (src_alloc_x),
      .alloc_ctu_y_i    (src_alloc_y),
      .no_field_i       (no_field),
      .no_field_buffer_i(no_field_buffer),
      .src_beat_i       (beat_valid_q[StreamSource]),
      .field_beat_i     (beat_valid_q[StreamField]),
      .beat_i           (beat_q),
      .ready_o          (buffer_ready),
      .src_err_o        (buffer_src_err),
      .field_err_o      (buffer_field_err),
      .qp_o             (buffer_qp),
      .temporal_o       (buffer_temporal),
      .ctu_x_o          (buffer_ctu_x),
      .ctu_y_o          (buffer_ctu_y),
      .rd_next_en_i     (src_next),
      .rd_next_row_i    (src_next_row),
      .rd_en_i          (src_read),
      .rd_buffer_i      (fme_src_buffer_i),
      .rd_row_i         (src_read_row),
      .rd_gnt_o         (src_read_gnt),
      .rd_data_o        (src_read_data)
  );

  // Source reads of refinement, one requester per loader
  logic [Lanes-1:0][FmeSlots-1:0][5:0] src_read_x_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < FmeSlots; slot++) begin
        src_next[lane*FmeSlots+slot] = fme_src_next_en_i[lane][slot];
        src_next_row[lane*FmeSlots+slot] = fme_src_next_y_i[lane][slot];
        src_read[lane*FmeSlots+slot] = fme_src_en_i[lane][slot];
        src_read_row[lane*FmeSlots+slot] = fme_src_y_i[lane][slot];
        fme_src_gnt_o[lane][slot] = src_read_gnt[lane*FmeSlots+slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < FmeSlots; slot++) begin
        if (fme_src_gnt_o[lane][slot]) src_read_x_q[lane][slot] <= fme_src_x_i[lane][slot];
      end
    end
  end

  // Columns past the CTU belong to masked 4x4 blocks and read the last column
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < FmeSlots; slot++) begin
        for (int sample = 0; sample < 8; sample ++) begin
          logic [6:0] column;
          column = 7'(src_read_x_q[lane][slot]) + 7'(sample);
          fme_src_data_o[lane][slot][sample] =
              src_read_data[lane*FmeSlots+slot][column[6]?6'd63 : column[5:0]];
        end
      end
    end
  end

  // Source buffers are held until both the search (the truncated copy in
  // tme_hv) and the refinement of their CTU are done
  logic [1:0] hv_busy_q;
  logic [1:0] full_busy_q;
  logic search_buffer_q;
  logic refine_buffer_q;

  assign buffer_free = !hv_busy_q[src_alloc_buffer_q] && !full_busy_q[src_alloc_buffer_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hv_busy_q <= '0;
      full_busy_q <= '0;
      src_alloc_buffer_q <= 1'b0;
      search_buffer_q <= 1'b0;
      refine_buffer_q <= 1'b0;
    end else if (job_start_i) begin
      hv_busy_q <= '0;
      full_busy_q <= '0;
      src_alloc_buffer_q <= 1'b0;
      search_buffer_q <= 1'b0;
      refine_buffer_q <= 1'b0;
    end else begin
      if (search_done_i) begin
        hv_busy_q[search_buffer_q] <= 1'b0;
        search_buffer_q <= !search_buffer_q;
      end
      if (refine_done_i) begin
        full_busy_q[refine_buffer_q] <= 1'b0;
        refine_buffer_q <= !refine_buffer_q;
      end
      if (src_alloc) begin
        hv_busy_q[src_alloc_buffer_q] <= 1'b1;
        full_busy_q[src_alloc_buffer_q] <= 1'b1;
        src_alloc_buffer_q <= !src_alloc_buffer_q;
      end
    end
  end

  // Release pointers, one step per pulse in tile scan
  logic [CtuColBits-1:0] done_x_q;
  logic [CtuRowBits-1:0] done_y_q;
  logic [CtuColBits-1:0] window_x_q;
  logic [CtuRowBits-1:0] window_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_x_q   <= '0;
      done_y_q   <= '0;
      window_x_q <= '0;
      window_y_q <= '0;
    end else if (job_start_i) begin
      done_x_q   <= job_i.tile_first_col;
      done_y_q   <= '0;
      window_x_q <= job_i.tile_first_col;
      window_y_q <= '0;
    end else begin
      if (search_done_i) begin
        if (done_x_q == job_i.tile_last_col) begin
          done_x_q <= job_i.tile_first_col;
          done_y_q <= done_y_q + 1'b1;
        end else begin
          done_x_q <= done_x_q + 1'b1;
        end
      end
      if (window_done_i) begin
        if (window_x_q == job_i.tile_last_col) begin
          window_x_q <= job_i.tile_first_col;
          window_y_q <= window_y_q + 1'b1;
        end else begin
          window_x_q <= window_x_q + 1'b1;
        end
      end
    end
  end

  // Token and mark pointers
  logic [CtuColBits-1:0] token_x_q;
  logic [CtuRowBits-1:0] token_y_q;
  logic token_buffer_q;
  logic tokens_done_q;
  logic [CtuColBits-1:0] mark_x_q;
  logic [CtuRowBits-1:0] mark_y_q;
  logic mark_buffer_q;
  logic mark_pending_q;
  logic marks_done_q;
  logic settle_q;

  // Lanes
  logic [Lanes-1:0] search_landed;
  logic [Lanes-1:0] search_err;
  logic [Lanes-1:0] refine_landed;
  logic [Lanes-1:0] refine_err;
  logic [Lanes-1:0] lane_h;
  logic [Lanes-1:0][2:0] lane_h_slot;
  logic [Lanes-1:0][CtuColBits-1:0] lane_strip;
  logic [Lanes-1:0][CtuRowBits-1:0] lane_ctu_y;
  logic [Lanes-1:0] strips_done;

  // CTUs tokened and not yet released by window_done_i, for the check that no ring slot is
  // written under a reader
  logic refining;

`ifndef SYNTHESIS
  logic [2:0] refining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refining_q <= '0;
    end else if (job_start_i) begin
      refining_q <= '0;
    end else begin
      refining_q <= refining_q + 3'(fetch_valid_o && fetch_ready_i) - 3'(window_done_i);
    end
  end

  assign refining = refining_q != '0;

  a_refining_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
                   window_done_i |-> refining_q != '0)
  else $error("tme_win: window released before its CTU was tokened");
`else
  assign refining = 1'b0;
`endif

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Stream = 1 + lane;

    tme_win_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_start_i    (job_start_i),
        .stop_i         (stop),
        .enable_i       (lane_enabled[lane]),
        .width_i        (job_i.width),
        .height_i       (job_i.height),
        .bit10_i        (job_i.bit10),
        .ctu_cols_i     (job_i.ctu_cols),
        .ctu_rows_i     (job_i.ctu_rows),
        .tile_first_i   (job_i.tile_first_col),
        .tile_last_i    (job_i.tile_last_col),
        .base_i         (job_i.ref_base[lane]),
        .stride_i       (job_i.ref_stride[lane]),
        .req_valid_o    (rd_req_valid_o[Stream]),
        .req_ready_i    (rd_req_ready_i[Stream]),
        .req_o          (rd_req_o[Stream]),
        .strips_done_o  (strips_done[lane]),
        .beat_valid_i   (beat_valid_q[Stream]),
        .beat_i         (beat_q),
        .beat_h_o       (lane_h[lane]),
        .beat_h_slot_o  (lane_h_slot[lane]),
        .beat_strip_o   (lane_strip[lane]),
        .beat_ctu_y_o   (lane_ctu_y[lane]),
        .search_done_i  (search_done_i),
        .window_done_i  (window_done_i),
        .done_ctu_x_i   (done_x_q),
        .done_ctu_y_i   (done_y_q),
        .window_ctu_x_i (window_x_q),
        .window_ctu_y_i (window_y_q),
        .search_ctu_x_i (token_x_q),
        .search_ctu_y_i (token_y_q),
        .search_landed_o(search_landed[lane]),
        .search_err_o   (search_err[lane]),
        .refine_ctu_x_i (mark_x_q),
        .refine_ctu_y_i (mark_y_q),
        .refine_landed_o(refine_landed[lane]),
        .refine_err_o   (refine_err[lane]),
        .refining_i     (refining),
        .next_en_i      (fme_next_en_i[lane]),
        .next_x_i       (fme_next_x_i[lane]),
        .next_y_i       (fme_next_y_i[lane]),
        .ref_en_i       (fme_ref_en_i[lane]),
        .ref_x_i        (fme_ref_x_i[lane]),
        .ref_y_i        (fme_ref_y_i[lane]),
        .ref_ctu_y_i    (fme_ctu_y_i[lane]),
        .ref_gnt_o      (fme_ref_gnt_o[lane]),
        .ref_data_o     (fme_ref_data_o[lane])
    );
  end

  // Streams without a lane in this build stay quiet
  for (genvar stream = 1 + Lanes; stream < StreamField; stream++) begin : g_no_lane
    assign rd_req_valid_o[stream] = 1'b0;
    assign rd_req_o[stream] = '0;
  end

  // Fetch token: the CTU's buffer holds its source, QP and field, and the
  // search window of every enabled lane has landed
  logic token_ready;
  logic token_taken;
  logic token_last_col;
  logic token_last_row;

  assign token_last_col = token_x_q == job_i.tile_last_col;
  assign token_last_row = CtuRowCountBits'(token_y_q) == job_i.ctu_rows - 1'b1;
  assign token_ready = running_q && !abort_i && !tokens_done_q && !mark_pending_q &&
      !settle_q && !fetch_valid_o && buffer_ready[token_buffer_q] &&
      buffer_ctu_x[token_buffer_q] == token_x_q && buffer_ctu_y[token_buffer_q] == token_y_q &&
      (&search_landed);
  assign token_taken = fetch_valid_o && fetch_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_o <= 1'b0;
      fetch_o <= '0;
    end else if (job_start_i || abort_i) begin
      fetch_valid_o <= 1'b0;
    end else if (token_ready) begin
      fetch_valid_o <= 1'b1;
      fetch_o.token.ctu_x <= token_x_q;
      fetch_o.token.ctu_y <= token_y_q;
      fetch_o.token.last_col <= token_last_col;
      fetch_o.token.last_row <= token_last_row;
      fetch_o.token.src_err <= buffer_src_err[token_buffer_q];
      fetch_o.token.strip_err <= |search_err;
      fetch_o.token.field_err <= buffer_field_err[token_buffer_q];
      fetch_o.qp <= buffer_qp[token_buffer_q];
      fetch_o.temporal <= buffer_temporal[token_buffer_q];
    end else if (token_taken) begin
      fetch_valid_o <= 1'b0;
    end
  end

  // Mark: the refinement window of the CTU last tokened has landed
  logic mark_ready;

  assign mark_ready = running_q && !abort_i && mark_pending_q && !settle_q && (&refine_landed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_o <= 1'b0;
      mark_o <= '0;
    end else begin
      mark_valid_o <= mark_ready && !job_start_i;
      if (mark_ready) begin
        mark_o.ctu_x <= mark_x_q;
        mark_o.ctu_y <= mark_y_q;
        mark_o.src_err <= buffer_src_err[mark_buffer_q];
        mark_o.strip_err <= |refine_err;
        mark_o.field_err <= buffer_field_err[mark_buffer_q];
        mark_o.marked <= buffer_src_err[mark_buffer_q] || buffer_field_err[mark_buffer_q] ||
            (|refine_err);
      end
    end
  end

  // Pointers move on a taken token and an issued mark. The window checks are
  // registered, so each move waits a cycle for them to follow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      token_x_q <= '0;
      token_y_q <= '0;
      token_buffer_q <= 1'b0;
      tokens_done_q <= 1'b0;
      mark_x_q <= '0;
      mark_y_q <= '0;
      mark_buffer_q <= 1'b0;
      mark_pending_q <= 1'b0;
      marks_done_q <= 1'b0;
      settle_q <= 1'b0;
    end else if (job_start_i) begin
      running_q <= 1'b1;
      token_x_q <= job_i.tile_first_col;
      token_y_q <= '0;
      token_buffer_q <= 1'b0;
      tokens_done_q <= 1'b0;
      mark_x_q <= job_i.tile_first_col;
      mark_y_q <= '0;
      mark_buffer_q <= 1'b0;
      mark_pending_q <= 1'b0;
      marks_done_q <= 1'b0;
      settle_q <= 1'b1;
    end else if (abort_i) begin
      running_q <= 1'b0;
    end else begin
      settle_q <= token_taken || mark_ready;
      if (token_taken) begin
        mark_x_q <= fetch_o.token.ctu_x;
        mark_y_q <= fetch_o.token.ctu_y;
        mark_buffer_q <= token_buffer_q;
        mark_pending_q <= 1'b1;
        token_buffer_q <= !token_buffer_q;
        if (fetch_o.token.last_col && fetch_o.token.last_row) begin
          tokens_done_q <= 1'b1;
        end else if (fetch_o.token.last_col) begin
          token_x_q <= job_i.tile_first_col;
          token_y_q <= token_y_q + 1'b1;
        end else begin
          token_x_q <= token_x_q + 1'b1;
        end
      end
      if (mark_ready) begin
        mark_pending_q <= 1'b0;
        if (tokens_done_q) marks_done_q <= 1'b1;
      end
    end
  end

  assign idle_o = !running_q || marks_done_q;

  // Copy of every source beat, and of every strip beat that has an H slot, for tme_hv
  logic source_beat;
  logic [Lanes-1:0] strip_beat;
  logic [Lanes-1:0] h_beat;

  assign source_beat = beat_valid_q[StreamSource] && !beat_q.tag[QpTagBit];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      strip_beat[lane] = beat_valid_q[1+lane];
      h_beat[lane] = strip_beat[lane] && lane_h[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hv_beat_valid_o <= '0;
    end else begin
      hv_beat_valid_o <= (source_beat ? lane_enabled : '0) | h_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_beat) begin
      hv_beat_o.kind  <= HvSource;
      hv_beat_o.slot  <= {2'b00, beat_q.tag[0]};
      hv_beat_o.strip <= '0;
      hv_beat_o.ctu_x <= buffer_ctu_x[beat_q.tag[0]];
      hv_beat_o.ctu_y <= buffer_ctu_y[beat_q.tag[0]];
      hv_beat_o.row   <= {2'b00, beat_q.tag[6:1]};
      hv_beat_o.last  <= beat_q.tag[7];
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (strip_beat[lane]) begin
        hv_beat_o.kind  <= HvStrip;
        hv_beat_o.slot  <= lane_h_slot[lane];
        hv_beat_o.strip <= lane_strip[lane];
        hv_beat_o.ctu_x <= '0;
        hv_beat_o.ctu_y <= lane_ctu_y[lane];
        hv_beat_o.row   <= 8'(beat_q.tag[SlotBits+:RowBits]);
        hv_beat_o.last  <= beat_q.tag[SlotBits+RowBits];
      end
    end
    if (|beat_valid_q) begin
      hv_beat_o.beat <= beat_q.beat[1:0];
      hv_beat_o.row_end <= beat_q.last;
      hv_beat_o.data <= beat_q.data;
    end
  end

  // Fields not used here
  logic unused_fields;
  assign unused_fields = ^{fetch_done, strips_done, beat_q.beat[4:2]};

  // Checks
  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_beat_valid_i))
  else $error("tme_win: more than one stream returned a beat");

  a_token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i || abort_i)
                   fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_o
  ))
  else $error("tme_win: fetch token changed before it was taken");

  a_mark_before_next_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_ready |-> !mark_pending_q)
  else $error("tme_win: token offered before the mark of the CTU before it");

  a_window_done_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_done_i |-> !(mark_pending_q && window_x_q == mark_x_q &&
                                       window_y_q == mark_y_q))
  else
    $error(
        "tme_win: refinement window of CTU (%0d,%0d) released before its mark",
        window_x_q,
        window_y_q
    );

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_start_i && !idle_o |-> $stable(
      job_i
  ))
  else $error("tme_win: job descriptor changed while the job runs");

  a_quiet_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !running_q |-> rd_req_valid_o == '0 && !fetch_valid_o && !mark_valid_o)
  else $error("tme_win: activity outside a running job");

endmodule
