// H ring of one lane: truncated strips stored by rows, and the row read path
// of the array. Each slot holds one 64-column strip in three banks by row
// modulo 3, so a read of two rows, two or one apart, spanning two strips takes
// four banks in one cycle, and each bank holds 64 rows, the depth of a macro.
// A read returns the 32 samples of each row that the array takes, at full or
// half density, with columns outside the picture replaced by the edge sample.
module tme_hv_hring
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned Dim = QuarterSize,
    localparam int unsigned SlotBits = $clog2(Cfg.HSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    // Row write from the beat intake
    input logic                                 wr_valid_i,
    input logic [  SlotBits-1:0]                wr_slot_i,
    input logic [           7:0]                wr_row_i,
    input logic [CtuColBits-1:0]                wr_strip_i,
    input logic [CtuRowBits-1:0]                wr_ctu_y_i,
    input logic [ StripCols-1:0][TruncBits-1:0] wr_data_i,

    // Row read: rows a and b (b only with two_i) of strips a and b, where b is
    // the strip right of a or a again at the picture edge
    input logic                  rd_valid_i,
    input logic                  rd_two_i,
    input logic [CtuRowBits-1:0] rd_ctu_y_i,
    input logic [CtuColBits-1:0] rd_strip_a_i,
    input logic [CtuColBits-1:0] rd_strip_b_i,
    input logic [           7:0] rd_row_a_i,
    input logic [           7:0] rd_row_b_i,
    input logic [           6:0] rd_rotate_i,
    input logic                  rd_decimate_i,
    input logic [           5:0] rd_left_i,
    input logic [           5:0] rd_right_i,
    input logic [           6:0] rd_edge_i,

    // Three cycles after the read
    output logic [Dim-1:0][TruncBits-1:0] line_a_o,
    output logic [Dim-1:0][TruncBits-1:0] line_b_o
);

  localparam int unsigned Slots = Cfg.HSlots;
  localparam int unsigned Banks = 3;
  localparam int unsigned BankEntries = 2 ** $clog2(Banks);
  localparam int unsigned BankDepth = h_rows(Cfg) / Banks;
  localparam int unsigned AddrBits = $clog2(BankDepth);
  localparam int unsigned ThirdScale = 171;
  localparam int unsigned ThirdShift = 9;
  localparam int unsigned PairCols = 2 * StripCols;

  typedef logic [StripCols-1:0][TruncBits-1:0] strip_row_t;
  typedef logic [PairCols-1:0][TruncBits-1:0] pair_row_t;
  typedef logic [Dim-1:0][TruncBits-1:0] line_t;

  // Bank of a row: its remainder modulo 3, from the sum of its base-4 digits since 4 = 1 modulo 3
  function automatic logic [1:0] row_bank(logic [7:0] row);
    logic [3:0] digits;
    logic [2:0] rest;
    digits = 4'(row[1:0]) + 4'(row[3:2]) + 4'(row[5:4]) + 4'(row[7:6]);
    rest   = 3'(digits[1:0]) + 3'(digits[3:2]);
    case (rest)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4:       return 2'd1;
      default:          return 2'd2;
    endcase
  endfunction

  // Row within its bank: the row times 171 / 512 rounds down to the row / 3 below 512 rows
  function automatic logic [AddrBits-1:0] row_addr(logic [7:0] row);
    logic [16:0] scaled;
    scaled = 17'(row) * 17'(ThirdScale);
    return AddrBits'(scaled >> ThirdShift);
  endfunction

  // Slot table
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][CtuColBits-1:0] slot_strip_q;
  logic [Slots-1:0][CtuRowBits-1:0] slot_ctu_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_strip_q <= '0;
      slot_ctu_y_q <= '0;
    end else if (job_start_i) begin
      slot_valid_q <= '0;
    end else if (wr_valid_i) begin
      slot_valid_q[wr_slot_i] <= 1'b1;
      slot_strip_q[wr_slot_i] <= wr_strip_i;
      slot_ctu_y_q[wr_slot_i] <= wr_ctu_y_i;
    end
  end

  // Slot lookup
  logic [Slots-1:0] hit_a;
  logic [Slots-1:0] hit_b;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      hit_a[slot] = slot_valid_q[slot] && slot_ctu_y_q[slot] == rd_ctu_y_i &&
          slot_strip_q[slot] == rd_strip_a_i;
      hit_b[slot] = slot_valid_q[slot] && slot_ctu_y_q[slot] == rd_ctu_y_i &&
          slot_strip_q[slot] == rd_strip_b_i;
    end
  end

  // Banks
  logic [1:0] bank_a;
  logic [1:0] bank_b;
  logic [Banks-1:0] want;
  logic [Banks-1:0][AddrBits-1:0] read_addr;
  // The read selects a bank by a 2-bit index, so the entry past the last bank reads zeros
  strip_row_t [Slots-1:0][BankEntries-1:0] bank_data;

  assign bank_a = row_bank(rd_row_a_i);
  assign bank_b = row_bank(rd_row_b_i);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      want[bank] = bank_a == 2'(bank) || (rd_two_i && bank_b == 2'(bank));
      read_addr[bank] = (bank_a == 2'(bank)) ? row_addr(rd_row_a_i) : row_addr(rd_row_b_i);
    end
  end

  // Each slot registers its own copy of the row, address and bank enables, so the write does
  // not fan out from one register to every macro of the ring. The RAM write comes a cycle after
  // wr_valid_i, long before the search reads the strip.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic [Banks-1:0] bank_write_q;
    logic [AddrBits-1:0] slot_addr_q;
    strip_row_t slot_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_write_q <= '0;
      end else begin
        for (int bank = 0; bank < Banks; bank++) begin
          bank_write_q[bank] <= wr_valid_i && wr_slot_i == SlotBits'(slot) &&
              row_bank(wr_row_i) == 2'(bank);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_valid_i && wr_slot_i == SlotBits'(slot)) begin
        slot_addr_q <= row_addr(wr_row_i);
        slot_data_q <= wr_data_i;
      end
    end

    for (genvar bank = Banks; bank < BankEntries; bank++) begin : g_pad
      assign bank_data[slot][bank] = '0;
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic write;
      logic read;

      assign write = bank_write_q[bank];
      assign read  = rd_valid_i && (hit_a[slot] || hit_b[slot]) && want[bank];

      tme_ram_sp #(
          .Depth(BankDepth),
          .Width(StripCols * TruncBits)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (write || read),
          .we_i   (write),
          .addr_i (write ? slot_addr_q : read_addr[bank]),
          .wdata_i(slot_data_q),
          .rdata_o(bank_data[slot][bank])
      );

      a_no_meeting :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
      else $error("tme_hv_hring: writer and reader meet on slot %0d bank %0d", slot, bank);
    end
  end

  // Gather the two strips of each row
  logic [Slots-1:0] sel_a_q;
  logic [Slots-1:0] sel_b_q;
  logic [1:0] bank_a_q;
  logic [1:0] bank_b_q;
  logic [6:0] rotate_q[2];
  logic decimate_q[2];
  logic [5:0] left_q[2];
  logic [5:0] right_q[2];
  logic [6:0] edge_q[2];
  pair_row_t pair_a;
  pair_row_t pair_b;
  pair_row_t pair_a_q;
  pair_row_t pair_b_q;

  always_ff @(posedge clk_i) begin
    sel_a_q <= hit_a;
    sel_b_q <= hit_b;
    bank_a_q <= bank_a;
    bank_b_q <= bank_b;
    rotate_q[0] <= rd_rotate_i;
    decimate_q[0] <= rd_decimate_i;
    left_q[0] <= rd_left_i;
    right_q[0] <= rd_right_i;
    edge_q[0] <= rd_edge_i;
    rotate_q[1] <= rotate_q[0];
    decimate_q[1] <= decimate_q[0];
    left_q[1] <= left_q[0];
    right_q[1] <= right_q[0];
    edge_q[1] <= edge_q[0];
  end

  always_comb begin
    pair_a = '0;
    pair_b = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (sel_a_q[slot]) begin
        pair_a[StripCols-1:0] |= bank_data[slot][bank_a_q];
        pair_b[StripCols-1:0] |= bank_data[slot][bank_b_q];
      end
      if (sel_b_q[slot]) begin
        pair_a[PairCols-1:StripCols] |= bank_data[slot][bank_a_q];
        pair_b[PairCols-1:StripCols] |= bank_data[slot][bank_b_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_a_q <= pair_a;
    pair_b_q <= pair_b;
  end

  // Rotate to the first column, decimate, and replace columns outside the
  // picture. Column 0 of the pair is the left picture edge whenever a column
  // left of the picture is asked for.
  function automatic line_t extract(pair_row_t pair, logic [6:0] rotate, logic decimate,
                                    logic [5:0] left, logic [5:0] right, logic [6:0] edge_index);
    pair_row_t turned;
    line_t line;
    turned = pair;
    for (int step = 0; step < 7; step++) begin
      if (rotate[step]) begin
        turned = pair_row_t'({turned, turned} >> (TruncBits * (1 << step)));
      end
    end
    for (int col = 0; col < Dim; col++) begin
      if (col < int'(left)) line[col] = pair[0];
      else if (col >= int'(right)) line[col] = pair[edge_index];
      else if (decimate) line[col] = turned[2*col];
      else line[col] = turned[col];
    end
    return line;
  endfunction

  always_ff @(posedge clk_i) begin
    line_a_o <= extract(pair_a_q, rotate_q[1], decimate_q[1], left_q[1], right_q[1], edge_q[1]);
    line_b_o <= extract(pair_b_q, rotate_q[1], decimate_q[1], left_q[1], right_q[1], edge_q[1]);
  end

  // Checks
  a_strip_a_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> $onehot(hit_a))
  else $error("tme_hv_hring: strip %0d of CTU row %0d not held once", rd_strip_a_i, rd_ctu_y_i);

  a_strip_b_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> $onehot(hit_b))
  else $error("tme_hv_hring: strip %0d of CTU row %0d not held once", rd_strip_b_i, rd_ctu_y_i);

  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> 32'(rd_row_a_i) < h_rows(
      Cfg
  ) && (!rd_two_i || 32'(rd_row_b_i) < h_rows(
      Cfg
  )))
  else $error("tme_hv_hring: row past the strip");

  a_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_i |-> 32'(bank_a) < Banks && (!rd_two_i || 32'(bank_b) < Banks))
  else $error("tme_hv_hring: bank past the last one");

  a_rows_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_i && rd_two_i |-> bank_a != bank_b || rd_row_a_i == rd_row_b_i)
  else $error("tme_hv_hring: rows %0d and %0d share a bank", rd_row_a_i, rd_row_b_i);

  if (h_rows(Cfg) % Banks != 0 || h_rows(Cfg) > 2 ** ThirdShift) begin : g_bad_rows
    $error("tme_hv_hring: strip rows do not split into the banks");
  end

endmodule
