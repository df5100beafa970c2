// Refinement reads of one lane's full-precision ring
//
// Each requester asks for 16 samples of one picture row. We clamp the position into the picture
// and the stored rows, find the one or two ring slots that hold those columns and the bank of
// the row, and grant the requesters in fixed order as long as that bank of their slots is free
// this cycle, because every bank is a one-port RAM. The samples leave a cycle after the grant.
module tme_win_read
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Requesters = 1,
    localparam int unsigned Slots = Cfg.FullSlots,
    localparam int unsigned Bits = Cfg.SampleBits,
    localparam int unsigned RowBits = $clog2(full_rows(Cfg)),
    localparam int unsigned Banks = Cfg.FmeRate / 64,
    localparam int unsigned BankRowBits = $clog2((full_rows(Cfg) + Banks - 1) / Banks),
    localparam int unsigned Samples = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [12:0] width_i,
    input logic [12:0] height_i,
    input logic [ 5:0] ctu_y_i,

    input  logic [Slots-1:0]                                       slot_ready_i,
    input  logic [Slots-1:0][      5:0]                            slot_strip_i,
    input  logic [Slots-1:0][      5:0]                            slot_ctu_y_i,
    output logic [Slots-1:0][Banks-1:0]                            ram_en_o,
    output logic [Slots-1:0][Banks-1:0][BankRowBits-1:0]           ram_row_o,
    input  logic [Slots-1:0][Banks-1:0][  StripCols-1:0][Bits-1:0] ram_data_i,

    input  logic        [Requesters-1:0]                        en_i,
    input  logic signed [Requesters-1:0][       13:0]           x_i,
    input  logic signed [Requesters-1:0][       13:0]           y_i,
    output logic        [Requesters-1:0]                        gnt_o,
    output logic        [Requesters-1:0][Samples-1:0][Bits-1:0] data_o
);

  localparam int unsigned Above = Cfg.RangeY + FmeMarginLeft;
  localparam int unsigned Rows = full_rows(Cfg);
  localparam int unsigned BankBits = $clog2(Banks);

  function automatic logic [12:0] clamp(logic signed [14:0] v, logic signed [14:0] low,
                                        logic signed [14:0] high);
    return (v < low) ? 13'(low) : (v > high) ? 13'(high) : 13'(v);
  endfunction

  // Strip of a column, clamped into the picture
  function automatic logic [5:0] strip_of(logic signed [14:0] x);
    return 6'(clamp(x, 15'sd0, $signed({2'b00, width_i}) - 15'sd1) >> 6);
  endfunction

  // Rows of the CTU row's strips that hold picture samples
  logic signed [14:0] top;
  logic signed [14:0] first;
  logic signed [14:0] last;

  assign top = $signed({3'd0, ctu_y_i, 6'd0}) - 15'(Above);
  assign first = (top < 0) ? 15'sd0 : top;
  assign last = (top + 15'(Rows - 1) > $signed(
      {2'b00, height_i}
  ) - 15'sd1) ? $signed(
      {2'b00, height_i}
  ) - 15'sd1 : top + 15'(Rows - 1);

  // Lookup and grants
  logic [Requesters-1:0][Slots-1:0] first_slot;
  logic [Requesters-1:0][Slots-1:0] second_slot;
  logic [Requesters-1:0][RowBits-1:0] row;
  logic [Requesters-1:0][Banks-1:0] bank;
  logic [Requesters-1:0][5:0] first_strip;

  always_comb begin
    logic [Slots-1:0][Banks-1:0] claimed;
    claimed   = '0;
    ram_en_o  = '0;
    ram_row_o = '0;
    for (int req = 0; req < Requesters; req++) begin
      logic [5:0] left;
      logic [5:0] right;
      logic [12:0] picture_row;
      logic [Slots-1:0] slots;
      logic blocked;
      left = strip_of(15'($signed(x_i[req])));
      right = strip_of(15'($signed(x_i[req])) + 15'(Samples - 1));
      picture_row = clamp(15'($signed(y_i[req])), first, last);
      row[req] = RowBits'($signed({2'b00, picture_row}) - top);
      first_strip[req] = left;
      for (int b = 0; b < Banks; b++) begin
        bank[req][b] = (row[req] & RowBits'(Banks - 1)) == RowBits'(b);
      end
      for (int slot = 0; slot < Slots; slot++) begin
        first_slot[req][slot] = slot_ready_i[slot] && slot_ctu_y_i[slot] == ctu_y_i &&
            slot_strip_i[slot] == left;
        second_slot[req][slot] = slot_ready_i[slot] && slot_ctu_y_i[slot] == ctu_y_i &&
            slot_strip_i[slot] == right;
      end
      slots   = first_slot[req] | second_slot[req];
      blocked = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slots[slot] && (claimed[slot] & bank[req]) != '0) blocked = 1'b1;
      end
      gnt_o[req] = en_i[req] && !blocked;
      if (gnt_o[req]) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (slots[slot]) begin
            claimed[slot] |= bank[req];
            for (int b = 0; b < Banks; b++) begin
              if (bank[req][b]) begin
                ram_en_o[slot][b]  = 1'b1;
                ram_row_o[slot][b] = BankRowBits'(row[req] >> BankBits);
              end
            end
          end
        end
      end
    end
  end

  // Column and slot of every sample, worked out at the grant so that a cycle later the RAM data
  // only passes the sample multiplexers
  logic [Requesters-1:0][Samples-1:0][5:0] column_q;
  logic [Requesters-1:0][Samples-1:0][Slots-1:0] from_q;
  logic [Requesters-1:0][Banks-1:0] bank_q;

  always_ff @(posedge clk_i) begin
    for (int req = 0; req < Requesters; req++) begin
      if (gnt_o[req]) begin
        bank_q[req] <= bank[req];
        for (int sample = 0; sample < Samples; sample++) begin
          logic [11:0] column;
          column = 12'(clamp(15'($signed(x_i[req])) + 15'(sample), 15'sd0,
                             $signed({2'b00, width_i}) - 15'sd1));
          column_q[req][sample] <= column[5:0];
          from_q[req][sample] <= (column[11:6] == first_strip[req]) ? first_slot[req] :
              second_slot[req];
        end
      end
    end
  end

  always_comb begin
    for (int req = 0; req < Requesters; req++) begin
      for (int sample = 0; sample < Samples; sample++) begin
        data_o[req][sample] = '0;
        for (int slot = 0; slot < Slots; slot++) begin
          for (int b = 0; b < Banks; b++) begin
            if (from_q[req][sample][slot] && bank_q[req][b])
              data_o[req][sample] = ram_data_i[slot][b][column_q[req][sample]];
          end
        end
      end
    end
  end

  // Checks
  for (genvar req = 0; req < Requesters; req++) begin : g_check
    a_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) en_i[req] |-> $onehot(
        first_slot[req]
    ) && $onehot(
        second_slot[req]
    ))
    else $error("tme_win_read: requester %0d reads a strip that is not in the ring", req);
  end

endmodule
