// Patch loader of one slot: reference and source blocks of the slot's regions
//
// The ring rows and the source rows are interleaved over one-port banks, and in every cycle each
// loader owns one bank of each, picked by a phase that all loaders share plus the loader's own
// number. We read the rows of a region in the order that follows the owned banks, so the loaders
// never meet while every grant comes, and a region takes 16 cycles.
module tme_fme_load
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Lane = 0,
    parameter int unsigned Slot = 0,
    parameter int unsigned Depth = 48,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned PhaseBits = 3,
    localparam int unsigned PerBuffer = MaxRegions / Slots,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned PatchBits = (PatchSide * PatchSide + BlockSide * BlockSide) * Bits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                        start_i,
    input  group_id_t                   id_i,
    input  group_ctx_t                  ctx_i,
    input  logic       [           1:0] buffer_i,
    input  logic       [CtuColBits-1:0] ctu_x_i,
    input  logic       [CtuRowBits-1:0] ctu_y_i,
    input  logic       [HeightBits-1:0] height_i,
    input  logic       [ PhaseBits-1:0] phase_i,
    output logic                        busy_o,

    output logic                                  ref_next_en_o,
    output logic signed [         13:0]           ref_next_x_o,
    output logic signed [         13:0]           ref_next_y_o,
    output logic                                  ref_rd_en_o,
    input  logic                                  ref_rd_gnt_i,
    output logic signed [         13:0]           ref_rd_x_o,
    output logic signed [         13:0]           ref_rd_y_o,
    input  logic        [PatchSide-1:0][Bits-1:0] ref_rd_data_i,
    output logic                                  src_next_en_o,
    output logic        [          5:0]           src_next_y_o,
    output logic                                  src_rd_en_o,
    input  logic                                  src_rd_gnt_i,
    output logic        [          5:0]           src_rd_x_o,
    output logic        [          5:0]           src_rd_y_o,
    input  logic        [BlockSide-1:0][Bits-1:0] src_rd_data_i,

    output logic                 wr_next_en_o,
    output logic [ AddrBits-1:0] wr_next_addr_o,
    output logic [PatchBits-1:0] wr_data_o
);

  typedef enum logic [2:0] {
    LoadIdle,
    LoadDescribe,
    LoadFinish,
    LoadFirst,
    LoadRead
  } load_state_e;

  load_state_e state_q;
  group_id_t id_q;
  group_ctx_t ctx_q;
  logic [6:0] region_q;
  logic [AddrBits-1:0] base_q;
  logic [AddrBits-1:0] index_q;
  logic [3:0] row_q;
  logic [PatchSide-1:0] ref_done_q;
  logic [BlockSide-1:0] src_done_q;
  logic [PatchSide-1:0] ref_done;
  logic [BlockSide-1:0] src_done;
  imv_t next_mv;
  logic [12:0] span_start_q;
  logic [3:0] span_skip_q;
  logic [3:0] span_last_q;
  logic [12:0] span_start;
  logic [3:0] span_skip;
  logic [3:0] span_last;
  logic ref_go;
  logic src_go;
  logic complete;
  region_t desc_q;
  imv_t mv_q;
  logic [6:0] regions;
  logic [6:0] next_region;
  region_t desc;

  // The next region is described ahead in two registered halves, and the second half holds the
  // region's row span as well, so the lookup and the row span never share a cycle and the first
  // reads of the next region are presented from registers. A region that the chosen split leaves
  // idle takes its 16 cycles without reads, which keeps the cycles of a CTU the same whatever the
  // split.
  logic [6:0] look_q;
  region_part_t part_q;
  region_t ahead_q;
  imv_t ahead_mv_q;
  logic signed [13:0] ahead_x_q;
  logic signed [13:0] x_q;

  assign regions = group_regions(Cfg, group_kind(id_q));
  assign next_region = region_q + 7'(Slots);
  assign desc = region_finish(id_q, part_q);
  assign next_mv = part_q.pu ? ctx_q[part_q.cu].mv1 : ctx_q[part_q.cu].mv0;

  // Rows of the next patch. Rows outside the picture or the ring take the nearest edge row, so we
  // read the span of distinct rows once and write each edge row into every patch row that takes
  // it. A read of a clamped row would go to another loader's bank.
  localparam int unsigned Above = Cfg.RangeY + FmeMarginLeft;
  localparam int unsigned PatchMargin = (PatchSide - BlockSide) / 2;
  localparam int unsigned Rows = full_rows(Cfg);

  // Left column of a patch in the picture. A read at or right of column 8191 takes only the
  // picture's last column, so we stop there rather than wrap the 14-bit port in an 8192-wide
  // picture. The column is registered with the region, which keeps the adders off the presented
  // read.
  localparam logic signed [14:0] XLast = 15'(2 ** 13 - 1);

  function automatic logic signed [13:0] patch_x(logic [CtuColBits-1:0] ctu_x, logic [5:0] offset,
                                                 logic signed [ImvBits-1:0] mv_x);
    logic signed [14:0] x;
    x = $signed({2'b00, ctu_x, 6'd0}) + $signed({9'd0, offset}) + 15'(mv_x) - 15'(PatchMargin);
    return (x > XLast) ? 14'(XLast) : 14'(x);
  endfunction

  logic signed [14:0] ctu_top;
  logic signed [14:0] ring_top;
  logic signed [14:0] picture_last;
  logic signed [14:0] ctu_top_q;
  logic signed [14:0] ring_first_q;
  logic signed [14:0] ring_last_q;
  logic signed [14:0] patch_top;
  logic signed [14:0] patch_bottom;
  logic signed [14:0] span_end;

  assign ctu_top = 15'($signed({1'b0, ctu_y_i, 6'd0}));
  assign ring_top = ctu_top - 15'(Above);
  assign picture_last = $signed({2'b00, height_i}) - 15'sd1;

  // The CTU and the job hold while the loader runs, so their bounds are registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctu_top_q <= '0;
      ring_first_q <= '0;
      ring_last_q <= '0;
    end else begin
      ctu_top_q <= ctu_top;
      ring_first_q <= (ring_top < 0) ? 15'sd0 : ring_top;
      ring_last_q <= (ring_top + 15'(Rows - 1) > picture_last) ? picture_last :
          ring_top + 15'(Rows - 1);
    end
  end

  assign patch_top = ctu_top_q + 15'(desc.y) + 15'(next_mv.y) - 15'(PatchMargin);
  assign patch_bottom = patch_top + 15'(PatchSide - 1);
  assign span_start = 13'((patch_top < ring_first_q) ? ring_first_q :
                          (patch_top > ring_last_q) ? ring_last_q : patch_top);
  assign span_end = (patch_bottom < ring_first_q) ? ring_first_q :
      (patch_bottom > ring_last_q) ? ring_last_q : patch_bottom;
  assign span_skip = 4'($signed({2'b00, span_start}) - patch_top);
  assign span_last = 4'(span_end - $signed({2'b00, span_start}));

  // Patch rows past the span are never read, so a region starts with them counted as done
  logic [PatchSide-1:0] span_beyond;

  always_comb begin
    for (int row = 0; row < PatchSide; row++) span_beyond[row] = 4'(row) > span_last;
  end

  // Description and span of the next region
  logic [12:0] ahead_start_q;
  logic [3:0] ahead_skip_q;
  logic [3:0] ahead_last_q;
  logic [PatchSide-1:0] ahead_beyond_q;

  always_ff @(posedge clk_i) begin
    part_q <= region_start(Cfg, id_q, look_q, ctx_q);
    ahead_q <= desc;
    ahead_mv_q <= next_mv;
    ahead_x_q <= patch_x(ctu_x_i, desc.x, next_mv.x);
    ahead_start_q <= span_start;
    ahead_skip_q <= span_skip;
    ahead_last_q <= span_last;
    ahead_beyond_q <= span_beyond;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      id_q <= '0;
      ctx_q <= '0;
      region_q <= '0;
      look_q <= '0;
      base_q <= '0;
      index_q <= '0;
      row_q <= '0;
      ref_done_q <= '0;
      src_done_q <= '0;
      desc_q <= '0;
      mv_q <= '0;
      x_q <= '0;
      span_start_q <= '0;
      span_skip_q <= '0;
      span_last_q <= '0;
    end else if (clear_i) begin
      state_q <= LoadIdle;
    end else begin
      case (state_q)
        LoadIdle: begin
          if (start_i) begin
            state_q <= LoadDescribe;
            id_q <= id_i;
            ctx_q <= ctx_i;
            region_q <= 7'(Slot);
            look_q <= 7'(Slot);
            base_q <= AddrBits'(32'(buffer_i) * PerBuffer);
            index_q <= '0;
          end
        end
        LoadDescribe: begin
          state_q <= LoadFinish;
        end
        LoadFinish: begin
          state_q <= LoadFirst;
        end
        LoadFirst: begin
          desc_q <= ahead_q;
          mv_q <= ahead_mv_q;
          x_q <= ahead_x_q;
          look_q <= next_region;
          span_start_q <= ahead_start_q;
          span_skip_q <= ahead_skip_q;
          span_last_q <= ahead_last_q;
          row_q <= '0;
          ref_done_q <= ahead_beyond_q;
          src_done_q <= '0;
          if (region_q >= regions) state_q <= LoadIdle;
          else state_q <= LoadRead;
        end
        LoadRead: begin
          if (row_q != 4'(PatchSide - 1)) row_q <= row_q + 1'b1;
          ref_done_q <= ref_done;
          src_done_q <= src_done;
          if (complete) begin
            desc_q <= ahead_q;
            mv_q <= ahead_mv_q;
            x_q <= ahead_x_q;
            span_start_q <= ahead_start_q;
            span_skip_q <= ahead_skip_q;
            span_last_q <= ahead_last_q;
            row_q <= '0;
            ref_done_q <= ahead_beyond_q;
            src_done_q <= '0;
            region_q <= next_region;
            look_q <= look_q + 7'(Slots);
            index_q <= index_q + 1'b1;
            if (next_region >= regions) state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // Owned banks. Ring rows are counted from the ring's top, RangeY + 3 rows above the CTU, and
  // the bank of a ring row is the row modulo the loaders of a lane. Source rows use eight banks
  // shared by the loaders of both lanes.
  localparam int unsigned RefBanks = Slots;

  logic [3:0] ref_owned;
  logic [3:0] ref_first;
  logic [3:0] ref_offset;
  logic [2:0] src_row;
  logic [3:0] ref_row;
  logic ref_pending;

  assign ref_owned = 4'(phase_i) + 4'(Slot);
  assign ref_first = 4'(span_start_q) + 4'(Above);
  assign ref_offset = (ref_owned - ref_first) & 4'(RefBanks - 1);
  assign src_row = 3'(phase_i) + 3'(Lane * Slots + Slot) - desc_q.y[2:0];

  always_comb begin
    ref_row = '0;
    ref_pending = 1'b0;
    for (int row = PatchSide - 1; row >= 0; row--) begin
      if ((4'(row) & 4'(RefBanks - 1)) == ref_offset && !ref_done_q[row]) begin
        ref_row = 4'(row);
        ref_pending = 1'b1;
      end
    end
  end

  // Reads, up to one reference row and one source row a cycle. A region is complete after 16
  // cycles and its last grant, even when clamping leaves fewer rows to read, so the cycles of a
  // CTU do not depend on its MVs and the two lanes stay in step. After a refusal we make no read
  // for a cycle, because the read we presented in the refused cycle assumed the grant.
  logic active;
  logic reading;
  logic refused_q;

  assign active = state_q == LoadRead && desc_q.valid;
  assign reading = active && !refused_q;
  assign ref_rd_en_o = reading && ref_pending;
  assign src_rd_en_o = reading && !src_done_q[src_row];
  assign ref_go = ref_rd_en_o && ref_rd_gnt_i;
  assign src_go = src_rd_en_o && src_rd_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refused_q <= 1'b0;
    else refused_q <= !clear_i && ((ref_rd_en_o && !ref_go) || (src_rd_en_o && !src_go));
  end

  always_comb begin
    ref_done = ref_done_q;
    src_done = src_done_q;
    if (ref_go) ref_done[ref_row] = 1'b1;
    if (src_go) src_done[src_row] = 1'b1;
  end

  assign complete = state_q == LoadRead && row_q == 4'(PatchSide - 1) &&
      (!desc_q.valid || (&ref_done && &src_done));
  assign ref_rd_x_o = x_q;
  assign ref_rd_y_o = 14'(span_start_q) + 14'(ref_row);

  assign src_rd_x_o = desc_q.x;
  assign src_rd_y_o = desc_q.y + 6'(src_row);

  // Next reference read, presented a cycle ahead so that the window can look up its slots and
  // bank. We present the read that follows if every read of this cycle is granted, so the grants
  // never reach these outputs and the presented read comes from registers and the shared phase
  // alone. This holds the region's end as well, which we foresee from the rows done or read now.
  // This cycle's row is the lowest row not done in the owned bank, so we mark as read every row
  // of that bank with no undone row of the bank below it, which keeps the pick of the row off
  // these paths. With more than one bank the next row lies in another bank than this one.
  function automatic logic [4:0] pick_row(logic [PatchSide-1:0] done, logic [3:0] offset);
    logic [4:0] pick;
    pick = '0;
    for (int row = PatchSide - 1; row >= 0; row--) begin
      if ((4'(row) & 4'(RefBanks - 1)) == offset && !done[row]) begin
        pick = {1'b1, 4'(row)};
      end
    end
    return pick;
  endfunction

  logic [PatchSide-1:0] ref_taken;
  logic [PatchSide-1:0] open_below;
  logic [PatchSide-1:0] in_bank;
  logic [BlockSide-1:0] src_taken;
  logic region_ends;
  logic [3:0] next_owned;
  logic [3:0] stay_offset;
  logic [3:0] fresh_offset;
  logic [4:0] stay_pick;
  logic [4:0] fresh_pick;
  logic fresh;
  logic fresh_live;

  always_comb begin
    open_below = '0;
    for (int row = RefBanks; row < PatchSide; row++) begin
      open_below[row] = open_below[row-RefBanks] || !ref_done_q[row-RefBanks];
    end
    for (int row = 0; row < PatchSide; row++) begin
      in_bank[row] = (4'(row) & 4'(RefBanks - 1)) == ref_offset;
    end
  end

  assign ref_taken = ref_done_q | ({PatchSide{ref_rd_en_o}} & in_bank & ~open_below);
  assign src_taken = src_done_q | ({BlockSide{src_rd_en_o}} & (BlockSide'(1) << src_row));
  assign region_ends = state_q == LoadRead && row_q == 4'(PatchSide - 1) &&
      (!desc_q.valid || (&ref_taken && &src_taken));

  assign next_owned = ref_owned + 4'd1;
  assign stay_offset = (next_owned - ref_first) & 4'(RefBanks - 1);
  assign fresh_offset = (next_owned - (4'(ahead_start_q) + 4'(Above))) & 4'(RefBanks - 1);
  assign stay_pick = pick_row((RefBanks > 1) ? ref_done_q : ref_taken, stay_offset);
  assign fresh_pick = pick_row(ahead_beyond_q, fresh_offset);
  assign fresh = state_q == LoadFirst || region_ends;
  assign fresh_live = ahead_q.valid &&
      ((state_q == LoadFirst) ? region_q < regions : next_region < regions);

  always_comb begin
    if (fresh) begin
      ref_next_en_o = fresh_live && fresh_pick[4];
      ref_next_x_o  = ahead_x_q;
      ref_next_y_o  = 14'(ahead_start_q) + 14'(fresh_pick[3:0]);
    end else begin
      ref_next_en_o = active && stay_pick[4];
      ref_next_x_o  = ref_rd_x_o;
      ref_next_y_o  = 14'(span_start_q) + 14'(stay_pick[3:0]);
    end
  end

  // Next source read, presented a cycle ahead in the same way. The next row is always the bank
  // after this one, so only the region's end depends on this cycle's reads.
  logic [5:0] next_desc_y;
  logic [2:0] next_src_row;

  assign next_desc_y   = fresh ? ahead_q.y : desc_q.y;
  assign next_src_row  = 3'(phase_i) + 3'd1 + 3'(Lane * Slots + Slot) - next_desc_y[2:0];
  assign src_next_y_o  = next_desc_y + 6'(next_src_row);
  assign src_next_en_o = fresh ? fresh_live : active && !src_done_q[next_src_row];

  // Rows land a cycle after their grant, and the patch is written once its last row is in
  logic ref_valid_q;
  logic src_valid_q;
  logic last_q;
  logic write_q;
  logic [3:0] land_low_q;
  logic [3:0] land_high_q;
  logic [2:0] land_src_row_q;
  logic [AddrBits-1:0] land_index_q;
  logic [PatchSide-1:0][PatchSide-1:0][Bits-1:0] patch_q;
  logic [BlockSide-1:0][BlockSide-1:0][Bits-1:0] source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
      src_valid_q <= 1'b0;
      last_q <= 1'b0;
      write_q <= 1'b0;
    end else begin
      ref_valid_q <= ref_go && !clear_i;
      src_valid_q <= src_go && !clear_i;
      last_q <= complete && desc_q.valid && !clear_i;
      write_q <= wr_next_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_go) begin
      land_low_q  <= (ref_row == 4'd0) ? 4'd0 : span_skip_q + ref_row;
      land_high_q <= (ref_row == span_last_q) ? 4'(PatchSide - 1) : span_skip_q + ref_row;
    end
    if (src_go) land_src_row_q <= src_row;
    if (complete) land_index_q <= base_q + index_q;
    for (int row = 0; row < PatchSide; row++) begin
      if (ref_valid_q && 4'(row) >= land_low_q && 4'(row) <= land_high_q) begin
        patch_q[row] <= ref_rd_data_i;
      end
    end
    if (src_valid_q) source_q[land_src_row_q] <= src_rd_data_i;
  end

  // The patch RAMs register the write enable and address themselves, so they leave a cycle
  // ahead of the data
  assign wr_next_en_o = last_q && !clear_i;
  assign wr_next_addr_o = land_index_q;
  assign wr_data_o = {source_q, patch_q};
  assign busy_o = state_q != LoadIdle || ref_valid_q || src_valid_q || write_q || last_q;

  logic unused;
  assign unused = ^{desc_q.gp, desc_q.cu, desc_q.pu, desc_q.mask, desc_q.quad, mv_q};

  // Every read was presented in the cycle before, and after a cycle without a refusal or a clear
  // the loader makes exactly the reads it presented
  a_next_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_rd_en_o |-> $past(
      ref_next_en_o
  ) && ref_rd_x_o == $past(
      ref_next_x_o
  ) && ref_rd_y_o == $past(
      ref_next_y_o
  ))
  else $error("tme_fme_load: reference read other than the one presented");

  a_next_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) src_rd_en_o |-> $past(
      src_next_en_o
  ) && src_rd_y_o == $past(
      src_next_y_o
  ))
  else $error("tme_fme_load: source read other than the one presented");

  a_presented_made :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refused_q && !$past(
      clear_i
  ) |-> ref_rd_en_o == $past(
      ref_next_en_o
  ) && src_rd_en_o == $past(
      src_next_en_o
  ))
  else $error("tme_fme_load: presented read not made without a refusal");

  // The span of the first region is worked out a cycle after the start from the registered CTU
  // row, so the row must hold from the start
  a_bounds_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != LoadIdle |-> $stable(
      ctu_y_i
  ) && $stable(
      ctu_x_i
  ) && $stable(
      height_i
  ))
  else $error("tme_fme_load: CTU position or picture height changed while loading");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == LoadIdle)
  else $error("tme_fme_load: start while loading");

endmodule
