// Final-prediction pass of the 2Nx2N groups and the block stream to tme_bi
//
// Once a 2Nx2N group has its final MVs, we issue its regions once more at the final position,
// four per cycle, and take the 14-bit intermediate samples off the slots ahead of the SATD. The
// pass borrows single slot cycles from the running step, and it issues a cycle only against a
// free place in the two-beat buffer, because the slot pipeline cannot stop. Beats leave in entry
// order, and the count of taken beats tells tme_fme when the CTU's stream is complete.
module tme_fme_final
  import tme_pkg::*;
  import tme_fme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgLarge,
    parameter type tag_t = logic,
    localparam int unsigned Depth = 2,
    localparam int unsigned Slots = Cfg.FmeRate / 64,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned PerBuffer = MaxRegions / Slots,
    localparam int unsigned AddrBits = $clog2(3 * PerBuffer)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic flush_i,

    // Group whose final MVs are known
    input  logic                          start_i,
    input  group_id_t                     start_id_i,
    input  logic      [         1:0]      start_buffer_i,
    input  qmv_t      [GroupPus-1:0]      start_mv_i,
    input  logic      [GroupPus-1:0][5:0] start_offset_i,
    output logic                          busy_o,
    output logic                          done_o,

    // Slot cycles of the pass
    output logic                     issue_o,
    output logic [AddrBits-1:0]      issue_addr_o,
    output logic [   Slots-1:0][5:0] issue_offset_o,
    output tag_t [   Slots-1:0]      issue_tag_o,

    // Intermediate samples off the slots
    input logic                                                       tap_valid_i,
    input tag_t [   Slots-1:0]                                        tap_tag_i,
    input logic [   Slots-1:0][BlockSide*BlockSide-1:0][PredBits-1:0] tap_pred_i,
    input logic [   Slots-1:0][BlockSide*BlockSide-1:0][    Bits-1:0] tap_src_i,
    input qmv_t [NumUnits-1:0]                                        mvp_i,

    // Stream
    output logic                  bi_valid_o,
    input  logic                  bi_ready_i,
    output bi_block_t [Slots-1:0] bi_o,
    output logic                  taken_all_o,
    input  logic                  ctu_start_i
);

  localparam int unsigned Beats = BiBlocks / Slots;
  localparam int unsigned CreditBits = $clog2(Depth + 1);

  typedef bi_block_t [Slots-1:0] beat_t;

  // Pass state
  logic pending_q;
  group_id_t id_q;
  logic [1:0] buffer_q;
  qmv_t [GroupPus-1:0] mv_q;
  logic [GroupPus-1:0][5:0] offset_q;
  logic [3:0] time_q;
  logic [3:0] times;
  logic [CreditBits-1:0] credit_q;
  logic pop;

  assign times   = 4'(group_regions(Cfg, group_kind(id_q)) >> $clog2(Slots)) - 4'd1;
  assign issue_o = pending_q && credit_q != '0 && !clear_i;
  assign done_o  = issue_o && time_q == times;
  assign busy_o  = pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      id_q <= '0;
      buffer_q <= '0;
      mv_q <= '0;
      offset_q <= '0;
      time_q <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
    end else if (start_i) begin
      pending_q <= 1'b1;
      id_q <= start_id_i;
      buffer_q <= start_buffer_i;
      mv_q <= start_mv_i;
      offset_q <= start_offset_i;
      time_q <= '0;
    end else if (issue_o) begin
      time_q <= time_q + 1'b1;
      if (done_o) pending_q <= 1'b0;
    end
  end

  // Credits: places in the FIFO not yet claimed by an issued beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditBits'(Depth);
    end else if (clear_i) begin
      credit_q <= CreditBits'(Depth);
    end else begin
      credit_q <= credit_q - CreditBits'(issue_o) + CreditBits'(pop);
    end
  end

  // Regions of this cycle
  always_comb begin
    issue_addr_o = AddrBits'(32'(buffer_q) * PerBuffer + 32'(time_q));
    for (int slot = 0; slot < Slots; slot++) begin
      final_region_t region;
      region = final_region(id_q, 7'(32'(time_q) * Slots + slot));
      issue_offset_o[slot] = offset_q[region.gp];
      issue_tag_o[slot] = '0;
      issue_tag_o[slot].cycle.predict = 1'b1;
      issue_tag_o[slot].cycle.unit = (id_q.quarter == 3'd4) ? 3'd0 : id_q.quarter + 1'b1;
      issue_tag_o[slot].slot.valid = 1'b1;
      issue_tag_o[slot].slot.gp = region.gp;
      issue_tag_o[slot].slot.mv = mv_q[region.gp];
      issue_tag_o[slot].slot.entry = region.entry;
      issue_tag_o[slot].slot.first = region.first;
      issue_tag_o[slot].slot.last = region.last;
    end
  end

  // Beats off the slots, with the MVD length against the unit's MVP
  logic  push;
  logic  in_ready;
  beat_t beat;

  assign push = tap_valid_i && tap_tag_i[0].cycle.predict && !flush_i;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      qmv_t mv;
      qmv_t mvp;
      mv = tap_tag_i[slot].slot.mv;
      mvp = mvp_i[tap_tag_i[slot].cycle.unit];
      beat[slot].valid = 1'b1;
      beat[slot].entry = tap_tag_i[slot].slot.entry;
      beat[slot].first = tap_tag_i[slot].slot.first;
      beat[slot].last = tap_tag_i[slot].slot.last;
      beat[slot].mv = mv;
      beat[slot].mvd_bits = MvdBitsWidth'(eg_bits((QmvBits + 1)'(mv.x) - (QmvBits + 1)'(mvp.x))) +
          MvdBitsWidth'(eg_bits((QmvBits + 1)'(mv.y) - (QmvBits + 1)'(mvp.y)));
      beat[slot].pred = tap_pred_i[slot];
      for (int sample = 0; sample < BlockSide * BlockSide; sample ++) begin
        beat[slot].src[sample] = MaxSampleBits'(tap_src_i[slot][sample]);
      end
    end
  end

  // Two beats in flops, the head offered and the tail behind it. The credits never let a third
  // beat arrive, and the stream holds the head until it is taken.
  logic  head_valid_q;
  logic  tail_valid_q;
  beat_t head_q;
  beat_t tail_q;

  assign in_ready = !tail_valid_q;
  assign bi_valid_o = head_valid_q;
  assign bi_o = head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (clear_i) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q <= tail_valid_q || push;
      tail_valid_q <= tail_valid_q && push;
    end else if (push) begin
      head_valid_q <= 1'b1;
      tail_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      head_q <= tail_valid_q ? tail_q : beat;
      if (push) tail_q <= beat;
    end else if (push) begin
      if (head_valid_q) tail_q <= beat;
      else head_q <= beat;
    end
  end

  assign pop = bi_valid_o && bi_ready_i;

  // Beats taken in this CTU
  logic [$clog2(Beats+1)-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (clear_i || ctu_start_i) begin
      taken_q <= '0;
    end else if (pop) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  assign taken_all_o = taken_q == ($clog2(Beats + 1))'(Beats);

  logic unused;
  assign unused = ^tap_tag_i;

  // Assertions
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> in_ready)
  else $error("tme_fme_final: beat without a place in the FIFO");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditBits'(Depth))
  else $error("tme_fme_final: credit count above the FIFO depth");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !pending_q || clear_i)
  else $error("tme_fme_final: new pass before the last one was issued");

  a_bi_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   bi_valid_o && !bi_ready_i |=> bi_valid_o && $stable(
      bi_o
  ))
  else $error("tme_fme_final: offered beat withdrawn or changed");

  a_whole_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tap_valid_i && tap_tag_i[0].cycle.predict |-> tap_tag_i[Slots-1].cycle.predict)
  else $error("tme_fme_final: beat split over cycles");

endmodule
