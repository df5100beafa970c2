// Refinement reads of one lane's full-precision ring
//
// Each requester presents its next read a cycle ahead. We look up the one or two slots that hold
// its 16 columns, the bank and row of its picture row, its edge masks and whether a requester
// before it claims the same bank of a shared slot, so the grant is only an AND of registers.
// A cycle after the grant each requester takes its left and right strip words, shifts the 128
// samples down to 16 by the column offset and replaces the samples past a picture edge.
module tme_win_read
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Requesters = 1,
    localparam int unsigned Slots = Cfg.FullSlots,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned Banks = Cfg.FmeRate / 64,
    localparam int unsigned BankRowBits = $clog2((full_rows(Cfg) + Banks - 1) / Banks),
    localparam int unsigned Samples = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ WidthBits-1:0] width_i,
    input logic [HeightBits-1:0] height_i,
    input logic [CtuRowBits-1:0] ctu_y_i,

    input  logic [Slots-1:0]                                            slot_ready_i,
    input  logic [Slots-1:0][CtuColBits-1:0]                            slot_strip_i,
    input  logic [Slots-1:0][CtuRowBits-1:0]                            slot_ctu_y_i,
    output logic [Slots-1:0][     Banks-1:0]                            ram_en_o,
    output logic [Slots-1:0][     Banks-1:0][BankRowBits-1:0]           ram_row_o,
    input  logic [Slots-1:0][     Banks-1:0][  StripCols-1:0][Bits-1:0] ram_data_i,

    input  logic        [Requesters-1:0]                        next_en_i,
    input  logic signed [Requesters-1:0][       13:0]           next_x_i,
    input  logic signed [Requesters-1:0][       13:0]           next_y_i,
    input  logic        [Requesters-1:0]                        en_i,
    input  logic signed [Requesters-1:0][       13:0]           x_i,
    input  logic signed [Requesters-1:0][       13:0]           y_i,
    output logic        [Requesters-1:0]                        gnt_o,
    output logic        [Requesters-1:0][Samples-1:0][Bits-1:0] data_o
);

  localparam int unsigned Above = Cfg.RangeY + FmeMarginLeft;
  localparam int unsigned Rows = full_rows(Cfg);
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned ColumnBits = $clog2(StripCols);
  localparam int unsigned WindowCols = 2 * StripCols;

  typedef logic [Slots-1:0][Banks-1:0] claim_t;
  typedef logic [StripCols-1:0][Bits-1:0] word_t;

  // Picture bounds. The job and the CTU row hold while a lane refines, so they are registered.
  logic signed [Samples-1:0][14:0] edge_limit_q;
  logic [6:0] last_strip_q;
  logic [ColumnBits-1:0] edge_column_q;
  logic signed [14:0] top_q;
  logic signed [14:0] first_row_q;
  logic signed [14:0] last_row_q;
  logic [RowBits-1:0] first_bank_q;
  logic [RowBits-1:0] last_bank_q;
  logic signed [14:0] top;
  logic signed [14:0] first_row;
  logic signed [14:0] last_row;
  logic signed [14:0] picture_last;

  assign top = $signed(15'({ctu_y_i, 6'd0})) - 15'(Above);
  assign picture_last = $signed(15'(height_i)) - 15'sd1;
  assign first_row = (top < 0) ? 15'sd0 : top;
  assign last_row = (top + 15'(Rows - 1) > picture_last) ? picture_last : top + 15'(Rows - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_limit_q <= '0;
      last_strip_q <= '0;
      edge_column_q <= '0;
      top_q <= '0;
      first_row_q <= '0;
      last_row_q <= '0;
      first_bank_q <= '0;
      last_bank_q <= '0;
    end else begin
      for (int sample = 0; sample < Samples; sample ++) begin
        edge_limit_q[sample] <= $signed(15'(width_i)) - 15'sd1 - $signed(15'(sample));
      end
      last_strip_q <= 7'((width_i - 1'b1) >> ColumnBits);
      edge_column_q <= ColumnBits'(width_i - 1'b1);
      top_q <= top;
      first_row_q <= first_row;
      last_row_q <= last_row;
      first_bank_q <= RowBits'(first_row - top) & RowBits'(Banks - 1);
      last_bank_q <= RowBits'(last_row - top) & RowBits'(Banks - 1);
    end
  end

  function automatic logic [CtuColBits-1:0] clamp_strip(logic signed [8:0] strip, logic [6:0] last);
    return CtuColBits
        '((strip < 0) ? 9'sd0 : (strip > $signed({2'b00, last})) ? $signed({2'b00, last}) : strip);
  endfunction

  // Two strips clamp to the same one when they are equal, both at or before strip 0, both at or
  // past the last strip, or the picture has one strip. We test this on the unclamped strips,
  // because the clamp ahead of a compare is the longest path from the presented read.
  function automatic logic same_strip(logic signed [8:0] a, logic a_low, logic a_high,
                                      logic signed [8:0] b, logic b_low, logic b_high,
                                      logic single);
    return a == b || (a_low && b_low) || (a_high && b_high) || single;
  endfunction

  // Ready slots of this CTU row, and those that hold the first or the last strip
  logic [Slots-1:0] slot_here;
  logic [Slots-1:0] slot_inside;
  logic [Slots-1:0] slot_first;
  logic [Slots-1:0] slot_last;
  logic single_strip;

  assign single_strip = last_strip_q == '0;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_here[slot]   = slot_ready_i[slot] && slot_ctu_y_i[slot] == ctu_y_i;
      slot_inside[slot] = slot_strip_i[slot] <= last_strip_q;
      slot_first[slot]  = slot_strip_i[slot] == '0;
      slot_last[slot]   = slot_strip_i[slot] == last_strip_q;
    end
  end

  // Lookup of the next reads. A read is blocked when a requester before it asks for the same bank
  // of a shared strip, whether or not that requester is granted itself, so the grant needs no
  // chain through the requesters.
  logic signed [Requesters-1:0][8:0] left_raw;
  logic signed [Requesters-1:0][8:0] right_raw;
  logic [Requesters-1:0] left_low;
  logic [Requesters-1:0] left_high;
  logic [Requesters-1:0] right_low;
  logic [Requesters-1:0] right_high;
  logic [Requesters-1:0][Slots-1:0] left_slot;
  logic [Requesters-1:0][Slots-1:0] right_slot;
  logic [Requesters-1:0][RowBits-1:0] bank_index;
  logic [Requesters-1:0][Banks-1:0] bank;
  logic [Requesters-1:0][BankRowBits-1:0] bank_row;
  logic [Requesters-1:0][Samples-1:0] left_edge;
  logic [Requesters-1:0][Samples-1:0] right_edge;
  logic [Requesters-1:0] found;
  logic [Requesters-1:0] blocked;

  always_comb begin
    for (int req = 0; req < Requesters; req++) begin
      logic signed [14:0] x;
      logic signed [14:0] y;
      logic signed [14:0] row;
      logic below;
      logic beyond;

      x = 15'($signed(next_x_i[req]));
      left_raw[req] = 9'(x >>> ColumnBits);
      right_raw[req] = left_raw[req] +
          ((x[ColumnBits-1:0] > ColumnBits'(StripCols - Samples)) ? 9'sd1 : 9'sd0);
      left_low[req] = $signed(left_raw[req]) <= 0;
      left_high[req] = $signed(left_raw[req]) >= $signed({2'b00, last_strip_q});
      right_low[req] = $signed(right_raw[req]) <= 0;
      right_high[req] = $signed(right_raw[req]) >= $signed({2'b00, last_strip_q});
      for (int slot = 0; slot < Slots; slot++) begin
        left_slot[req][slot] = slot_here[slot] &&
            ((slot_inside[slot] && left_raw[req] == $signed({2'b00, slot_strip_i[slot]})) ||
             (left_low[req] && slot_first[slot]) || (left_high[req] && slot_last[slot]));
        right_slot[req][slot] = slot_here[slot] &&
            ((slot_inside[slot] && right_raw[req] == $signed({2'b00, slot_strip_i[slot]})) ||
             (right_low[req] && slot_first[slot]) || (right_high[req] && slot_last[slot]));
      end
      found[req] = |left_slot[req] && |right_slot[req];

      y = 15'($signed(next_y_i[req]));
      below = y < first_row_q;
      beyond = y > last_row_q;
      row = below ? first_row_q : beyond ? last_row_q : y;
      bank_index[req] = below ? first_bank_q : beyond ? last_bank_q :
          RowBits'(y - top_q) & RowBits'(Banks - 1);
      for (int b = 0; b < Banks; b++) begin
        bank[req][b] = bank_index[req] == RowBits'(b);
      end
      bank_row[req] = BankRowBits'(RowBits'(row - top_q) >> BankBits);

      for (int sample = 0; sample < Samples; sample ++) begin
        left_edge[req][sample]  = x < -$signed(15'(sample));
        right_edge[req][sample] = x > $signed(edge_limit_q[sample]);
      end
    end

    for (int req = 0; req < Requesters; req++) begin
      blocked[req] = 1'b0;
      for (int other = 0; other < req; other++) begin
        if (next_en_i[other] && found[other] && bank_index[other] == bank_index[req] && (same_strip(
                left_raw[other],
                left_low[other],
                left_high[other],
                left_raw[req],
                left_low[req],
                left_high[req],
                single_strip
            ) || same_strip(
                left_raw[other],
                left_low[other],
                left_high[other],
                right_raw[req],
                right_low[req],
                right_high[req],
                single_strip
            ) || same_strip(
                right_raw[other],
                right_low[other],
                right_high[other],
                left_raw[req],
                left_low[req],
                left_high[req],
                single_strip
            ) || same_strip(
                right_raw[other],
                right_low[other],
                right_high[other],
                right_raw[req],
                right_low[req],
                right_high[req],
                single_strip
            ))) begin
          blocked[req] = 1'b1;
        end
      end
    end
  end

  logic [Requesters-1:0] en_q;
  logic [Requesters-1:0] found_q;
  logic [Requesters-1:0] blocked_q;
  claim_t [Requesters-1:0] claim_q;
  claim_t [Requesters-1:0] left_q;
  claim_t [Requesters-1:0] right_q;
  logic [Requesters-1:0][BankRowBits-1:0] bank_row_q;
  logic [Requesters-1:0][ColumnBits-1:0] offset_q;
  logic [Requesters-1:0][Samples-1:0] left_edge_q;
  logic [Requesters-1:0][Samples-1:0] right_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= '0;
      found_q <= '0;
      blocked_q <= '0;
      claim_q <= '0;
    end else begin
      for (int req = 0; req < Requesters; req++) begin
        en_q[req] <= next_en_i[req];
        found_q[req] <= found[req];
        blocked_q[req] <= blocked[req];
        for (int slot = 0; slot < Slots; slot++) begin
          claim_q[req][slot] <= (left_slot[req][slot] || right_slot[req][slot]) ? bank[req] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int req = 0; req < Requesters; req++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        left_q[req][slot]  <= left_slot[req][slot] ? bank[req] : '0;
        right_q[req][slot] <= right_slot[req][slot] ? bank[req] : '0;
      end
      bank_row_q[req] <= bank_row[req];
      offset_q[req] <= ColumnBits'(next_x_i[req]);
      left_edge_q[req] <= left_edge[req];
      right_edge_q[req] <= right_edge[req];
    end
  end

  // Grants and RAM reads
  assign gnt_o = en_q & found_q & ~blocked_q;

  always_comb begin
    ram_en_o  = '0;
    ram_row_o = '0;
    for (int req = 0; req < Requesters; req++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int b = 0; b < Banks; b++) begin
          if (gnt_o[req] && claim_q[req][slot][b]) begin
            ram_en_o[slot][b]  = 1'b1;
            ram_row_o[slot][b] = ram_row_o[slot][b] | bank_row_q[req];
          end
        end
      end
    end
  end

  // What the granted reads need when their words leave the RAMs
  claim_t [Requesters-1:0] take_left_q;
  claim_t [Requesters-1:0] take_right_q;
  logic [Requesters-1:0][ColumnBits-1:0] shift_q;
  logic [Requesters-1:0][Samples-1:0] left_pad_q;
  logic [Requesters-1:0][Samples-1:0] right_pad_q;

  always_ff @(posedge clk_i) begin
    for (int req = 0; req < Requesters; req++) begin
      if (gnt_o[req]) begin
        take_left_q[req] <= left_q[req];
        take_right_q[req] <= right_q[req];
        shift_q[req] <= offset_q[req];
        left_pad_q[req] <= left_edge_q[req];
        right_pad_q[req] <= right_edge_q[req];
      end
    end
  end

  // Strip words, funnel shift and edge samples
  always_comb begin
    for (int req = 0; req < Requesters; req++) begin
      word_t left_word;
      word_t right_word;
      logic [WindowCols-1:0][Bits-1:0] window;
      logic [Bits-1:0] left_sample;
      logic [Bits-1:0] right_sample;

      left_word  = '0;
      right_word = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        for (int b = 0; b < Banks; b++) begin
          left_word = left_word |
              ({$bits(word_t) {take_left_q[req][slot][b]}} & ram_data_i[slot][b]);
          right_word = right_word |
              ({$bits(word_t) {take_right_q[req][slot][b]}} & ram_data_i[slot][b]);
        end
      end

      window = {right_word, left_word};
      for (int level = ColumnBits - 1; level >= 0; level--) begin
        if (shift_q[req][level]) window = window >> ((1 << level) * Bits);
      end

      left_sample  = left_word[0];
      right_sample = right_word[edge_column_q];
      for (int sample = 0; sample < Samples; sample ++) begin
        data_o[req][sample] = left_pad_q[req][sample] ? left_sample :
            right_pad_q[req][sample] ? right_sample : window[sample];
      end
    end
  end

  // Checks. The lookup must match one that clamps the strips first.
  logic [Requesters-1:0][Slots-1:0] left_clamped;
  logic [Requesters-1:0][Slots-1:0] right_clamped;
  logic [Requesters-1:0] found_clamped;
  logic [Requesters-1:0] blocked_clamped;

  always_comb begin
    logic [Requesters-1:0][CtuColBits-1:0] left_strip;
    logic [Requesters-1:0][CtuColBits-1:0] right_strip;
    for (int req = 0; req < Requesters; req++) begin
      left_strip[req]  = clamp_strip(left_raw[req], last_strip_q);
      right_strip[req] = clamp_strip(right_raw[req], last_strip_q);
      for (int slot = 0; slot < Slots; slot++) begin
        left_clamped[req][slot]  = slot_here[slot] && slot_strip_i[slot] == left_strip[req];
        right_clamped[req][slot] = slot_here[slot] && slot_strip_i[slot] == right_strip[req];
      end
      found_clamped[req] = |left_clamped[req] && |right_clamped[req];
    end
    for (int req = 0; req < Requesters; req++) begin
      blocked_clamped[req] = 1'b0;
      for (int other = 0; other < req; other++) begin
        if (next_en_i[other] && found_clamped[other] && bank_index[other] == bank_index[req] &&
            (left_strip[other] == left_strip[req] || left_strip[other] == right_strip[req] ||
             right_strip[other] == left_strip[req] || right_strip[other] == right_strip[req])) begin
          blocked_clamped[req] = 1'b1;
        end
      end
    end
  end

  a_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   left_slot == left_clamped && right_slot == right_clamped &&
                   blocked == blocked_clamped)
  else $error("tme_win_read: strip lookup differs from the clamped lookup");

  a_bounds_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_en_i != '0 |-> $stable(
      width_i
  ) && $stable(
      height_i
  ) && $stable(
      ctu_y_i
  ))
  else $error("tme_win_read: picture size or CTU row changed under a read");

  for (genvar req = 0; req < Requesters; req++) begin : g_check
    // A presented read need not be made. Its grant still reads the RAMs and claims the bank.
    a_presented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     en_i[req] |-> en_q[req] && x_i[req] == $past(
        next_x_i[req]
    ) && y_i[req] == $past(
        next_y_i[req]
    ))
    else $error("tme_win_read: requester %0d reads other than it presented", req);

    a_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(bank[req]))
    else $error("tme_win_read: requester %0d has no single bank", req);

    for (genvar other = 0; other < req; other++) begin : g_pair
      a_claims_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gnt_o[req] && gnt_o[other] |-> (claim_q[req] & claim_q[other]) == '0)
      else $error("tme_win_read: requesters %0d and %0d granted on one bank", other, req);
    end
  end

endmodule
