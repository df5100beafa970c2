// V ring of one lane: transposed strips stored by columns, and the column read
// path of the array. A word holds one column of one 32-row block. Banks split
// the words by column modulo 3 and by block modulo 3, so two columns one or two
// apart over three consecutive blocks come out of one cycle's reads, and a
// column pair from the transposition writes two banks at once. Slots are taken
// in transposition order, one per strip.
module tme_hv_vring
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned Dim = QuarterSize,
    localparam int unsigned SlotBits = $clog2(Cfg.VSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    // Slot for the next strip to transpose
    input  logic                  alloc_i,
    input  logic [CtuColBits-1:0] alloc_strip_i,
    input  logic [CtuRowBits-1:0] alloc_ctu_y_i,
    output logic [  SlotBits-1:0] alloc_slot_o,

    // Column pair write from the transposition
    input logic                                        wr_valid_i,
    input logic [SlotBits-1:0]                         wr_slot_i,
    input logic [         4:0]                         wr_pair_i,
    input logic [         2:0]                         wr_block_i,
    input logic [         1:0][Dim-1:0][TruncBits-1:0] wr_data_i,

    // Column read: picture columns a and b (b only with two_i), rows from the
    // top of block rd_block_i plus rd_rotate_i
    input logic                  rd_valid_i,
    input logic                  rd_two_i,
    input logic [CtuRowBits-1:0] rd_ctu_y_i,
    input logic [ WidthBits-2:0] rd_col_a_i,
    input logic [ WidthBits-2:0] rd_col_b_i,
    input logic [           2:0] rd_block_i,
    input logic [           4:0] rd_rotate_i,
    input logic                  rd_decimate_i,

    // Three cycles after the read
    output logic [Dim-1:0][TruncBits-1:0] line_a_o,
    output logic [Dim-1:0][TruncBits-1:0] line_b_o
);

  localparam int unsigned Slots = Cfg.VSlots;
  localparam int unsigned ColBanks = 3;
  localparam int unsigned ColEntries = 2 ** $clog2(ColBanks);
  localparam int unsigned BlockBanks = 3;
  localparam int unsigned Blocks = h_rows(Cfg) / Dim;
  localparam int unsigned ThirdBits = $clog2((StripCols + ColBanks - 1) / ColBanks);
  localparam int unsigned AddrBits = ThirdBits + 1;
  localparam int unsigned BankDepth = 2 ** AddrBits;
  localparam int unsigned ThirdScale = 171;
  localparam int unsigned ThirdShift = 9;
  localparam int unsigned SpanRows = BlockBanks * Dim;

  typedef logic [Dim-1:0][TruncBits-1:0] word_t;
  typedef logic [SpanRows-1:0][TruncBits-1:0] span_t;
  typedef logic [Dim-1:0][TruncBits-1:0] line_t;

  // Block b sits in bank b mod 3, in the upper half of that bank from block 3
  function automatic logic [1:0] block_bank(logic [2:0] block);
    case (block)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4, 3'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Bank of a strip column: its remainder modulo 3, from the sum of its base-4 digits
  function automatic logic [1:0] col_bank(logic [5:0] col);
    logic [3:0] digits;
    logic [2:0] rest;
    digits = 4'(col[1:0]) + 4'(col[3:2]) + 4'(col[5:4]);
    rest   = 3'(digits[1:0]) + 3'(digits[3:2]);
    case (rest)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4:       return 2'd1;
      default:          return 2'd2;
    endcase
  endfunction

  // Column within its bank: the column times 171 / 512 rounds down to the column / 3
  function automatic logic [ThirdBits-1:0] col_third(logic [5:0] col);
    logic [14:0] scaled;
    scaled = 15'(col) * 15'(ThirdScale);
    return ThirdBits'(scaled >> ThirdShift);
  endfunction

  // Slot table and allocation
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][CtuColBits-1:0] slot_strip_q;
  logic [Slots-1:0][CtuRowBits-1:0] slot_ctu_y_q;
  logic [SlotBits-1:0] next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_strip_q <= '0;
      slot_ctu_y_q <= '0;
      next_q <= '0;
    end else if (job_start_i) begin
      slot_valid_q <= '0;
      next_q <= '0;
    end else if (alloc_i) begin
      slot_valid_q[next_q] <= 1'b1;
      slot_strip_q[next_q] <= alloc_strip_i;
      slot_ctu_y_q[next_q] <= alloc_ctu_y_i;
      next_q <= (next_q == SlotBits'(Slots - 1)) ? '0 : next_q + 1'b1;
    end
  end

  assign alloc_slot_o = next_q;

  // Lookup and bank addresses
  logic [Slots-1:0] hit_a;
  logic [Slots-1:0] hit_b;
  logic [1:0] col_bank_a;
  logic [1:0] col_bank_b;
  logic [ThirdBits-1:0] third_a;
  logic [ThirdBits-1:0] third_b;
  logic [1:0] first_bank;
  logic [BlockBanks-1:0] upper;

  assign col_bank_a = col_bank(rd_col_a_i[5:0]);
  assign col_bank_b = col_bank(rd_col_b_i[5:0]);
  assign third_a    = col_third(rd_col_a_i[5:0]);
  assign third_b    = col_third(rd_col_b_i[5:0]);
  assign first_bank = block_bank(rd_block_i);

  always_comb begin
    upper = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      hit_a[slot] = slot_valid_q[slot] && slot_ctu_y_q[slot] == rd_ctu_y_i &&
          slot_strip_q[slot] == rd_col_a_i[WidthBits-2:6];
      hit_b[slot] = slot_valid_q[slot] && slot_ctu_y_q[slot] == rd_ctu_y_i &&
          slot_strip_q[slot] == rd_col_b_i[WidthBits-2:6];
    end
    for (int offset = 0; offset < BlockBanks; offset++) begin
      logic [2:0] block;
      block = rd_block_i + 3'(offset);
      upper[block_bank(block)] = block >= 3'd3;
    end
  end

  // The read selects a column bank by a 2-bit index, so the entry past the last bank reads zeros
  word_t [Slots-1:0][ColEntries-1:0][BlockBanks-1:0] bank_data;

  // Each slot registers its own copy of the two columns, their addresses and the bank enables,
  // so the column pair that leaves the array does not fan out to every macro of the ring in its
  // own cycle. The RAM write comes a cycle after wr_valid_i, and the transposition drains before
  // any read.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic [ColBanks-1:0][BlockBanks-1:0] bank_write_q;
    logic [ColBanks-1:0][AddrBits-1:0] slot_addr_q;
    word_t [ColBanks-1:0] slot_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_write_q <= '0;
      end else begin
        for (int col = 0; col < ColBanks; col++) begin
          for (int bank = 0; bank < BlockBanks; bank++) begin
            bank_write_q[col][bank] <= wr_valid_i && wr_slot_i == SlotBits'(slot) &&
                block_bank(wr_block_i) == 2'(bank) &&
                (col_bank({wr_pair_i, 1'b0}) == 2'(col) || col_bank({wr_pair_i, 1'b1}) == 2'(col));
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_valid_i && wr_slot_i == SlotBits'(slot)) begin
        for (int half = 0; half < 2; half++) begin
          for (int col = 0; col < ColBanks; col++) begin
            if (col_bank({wr_pair_i, 1'(half)}) == 2'(col)) begin
              slot_addr_q[col] <= {wr_block_i >= 3'd3, col_third({wr_pair_i, 1'(half)})};
              slot_data_q[col] <= wr_data_i[half];
            end
          end
        end
      end
    end

    for (genvar col = ColBanks; col < ColEntries; col++) begin : g_pad
      assign bank_data[slot][col] = '0;
    end

    for (genvar col = 0; col < ColBanks; col++) begin : g_col
      logic use_a;
      logic use_b;

      assign use_a = hit_a[slot] && col_bank_a == 2'(col);
      assign use_b = rd_two_i && hit_b[slot] && col_bank_b == 2'(col);

      for (genvar bank = 0; bank < BlockBanks; bank++) begin : g_bank
        logic write;
        logic read;
        logic [AddrBits-1:0] read_addr;

        assign write = bank_write_q[col][bank];
        assign read = rd_valid_i && (use_a || use_b);
        assign read_addr = {upper[bank], use_a ? third_a : third_b};

        tme_ram_sp #(
            .Depth(BankDepth),
            .Width(Dim * TruncBits)
        ) u_ram (
            .clk_i  (clk_i),
            .en_i   (write || read),
            .we_i   (write),
            .addr_i (write ? slot_addr_q[col] : read_addr),
            .wdata_i(slot_data_q[col]),
            .rdata_o(bank_data[slot][col][bank])
        );

        a_no_meeting :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
        else $error("tme_hv_vring: writer and reader meet on slot %0d", slot);
      end

      a_one_word :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rd_valid_i && use_a && use_b |-> rd_col_a_i[5:0] == rd_col_b_i[5:0])
      else $error("tme_hv_vring: two words asked of one bank");
    end
  end

  // Gather three blocks of each column
  logic [Slots-1:0] sel_a_q;
  logic [Slots-1:0] sel_b_q;
  logic [1:0] col_bank_a_q;
  logic [1:0] col_bank_b_q;
  logic [1:0] first_bank_q;
  logic [4:0] rotate_q[2];
  logic decimate_q[2];
  span_t span_a;
  span_t span_b;
  span_t span_a_q;
  span_t span_b_q;

  always_ff @(posedge clk_i) begin
    sel_a_q <= hit_a;
    sel_b_q <= hit_b;
    col_bank_a_q <= col_bank_a;
    col_bank_b_q <= col_bank_b;
    first_bank_q <= first_bank;
    rotate_q[0] <= rd_rotate_i;
    decimate_q[0] <= rd_decimate_i;
    rotate_q[1] <= rotate_q[0];
    decimate_q[1] <= decimate_q[0];
  end

  always_comb begin
    span_a = '0;
    span_b = '0;
    for (int offset = 0; offset < BlockBanks; offset++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int bank = 0; bank < BlockBanks; bank++) begin
          if (block_bank(3'(int'(first_bank_q) + offset)) == 2'(bank)) begin
            if (sel_a_q[slot]) begin
              span_a[offset*Dim+:Dim] |= bank_data[slot][col_bank_a_q][bank];
            end
            if (sel_b_q[slot]) begin
              span_b[offset*Dim+:Dim] |= bank_data[slot][col_bank_b_q][bank];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    span_a_q <= span_a;
    span_b_q <= span_b;
  end

  // Rows from the top of the array down, at full or half density
  function automatic line_t extract(span_t span, logic [4:0] rotate, logic decimate);
    span_t turned;
    line_t line;
    turned = span >> (TruncBits * int'(rotate));
    for (int row = 0; row < Dim; row++) begin
      line[row] = decimate ? turned[2*row] : turned[row];
    end
    return line;
  endfunction

  always_ff @(posedge clk_i) begin
    line_a_o <= extract(span_a_q, rotate_q[1], decimate_q[1]);
    line_b_o <= extract(span_b_q, rotate_q[1], decimate_q[1]);
  end

  // Checks
  a_column_a_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> $onehot(hit_a))
  else $error("tme_hv_vring: column %0d of CTU row %0d not held once", rd_col_a_i, rd_ctu_y_i);

  a_column_b_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && rd_two_i |-> $onehot(hit_b))
  else $error("tme_hv_vring: column %0d of CTU row %0d not held once", rd_col_b_i, rd_ctu_y_i);

  a_column_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_i |-> 32'(col_bank_a) < ColBanks &&
                   (!rd_two_i || 32'(col_bank_b) < ColBanks))
  else $error("tme_hv_vring: column bank past the last one");

  a_read_block_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> 32'(rd_block_i) < Blocks)
  else $error("tme_hv_vring: read block past the strip");

  a_write_block_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> 32'(wr_block_i) < Blocks)
  else $error("tme_hv_vring: write block past the strip");

endmodule
