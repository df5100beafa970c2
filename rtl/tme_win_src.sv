// Full-precision source CTUs, double buffered, with the QP byte and the five
// temporal entries of each CTU. Source rows are padded at the right picture
// edge as they land, and the rows below the picture are filled with the last
// one afterwards. A buffer is ready once its source, QP and field are in.
// Rows are interleaved over two-port banks, one bank per reader rounded up to a
// power of two, and both buffers share each bank. Each reader presents its next
// row a cycle ahead, and we register its bank and whether a reader before it
// asks for the same bank, so the grant on the read port is an AND of registers.
// The writer only fills the buffer that is not read.
module tme_win_src
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    parameter int unsigned Readers = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    input logic [        WidthBits-1:0] width_i,
    input logic                         bit10_i,
    input logic [BlockColCountBits-1:0] block_cols_i,

    // A CTU takes a buffer
    input logic                  alloc_i,
    input logic                  alloc_buffer_i,
    input logic [CtuColBits-1:0] alloc_ctu_x_i,
    input logic [CtuRowBits-1:0] alloc_ctu_y_i,
    input logic                  no_field_i,
    input logic                  no_field_buffer_i,

    // Beats of stream 0 (source and QP) and stream 3 (field)
    input logic     src_beat_i,
    input logic     field_beat_i,
    input rd_beat_t beat_i,

    output logic      [1:0]                 ready_o,
    output logic      [1:0]                 src_err_o,
    output logic      [1:0]                 field_err_o,
    output logic      [1:0][           5:0] qp_o,
    output temporal_t [1:0][  NumUnits-1:0] temporal_o,
    output logic      [1:0][CtuColBits-1:0] ctu_x_o,
    output logic      [1:0][CtuRowBits-1:0] ctu_y_o,

    // Read ports, one row a cycle after the grant
    input  logic [Readers-1:0]                                  rd_next_en_i,
    input  logic [Readers-1:0][        5:0]                     rd_next_row_i,
    input  logic [Readers-1:0]                                  rd_en_i,
    input  logic                                                rd_buffer_i,
    input  logic [Readers-1:0][        5:0]                     rd_row_i,
    output logic [Readers-1:0]                                  rd_gnt_o,
    output logic [Readers-1:0][CtuSize-1:0][Cfg.SampleBits-1:0] rd_data_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned BankBits = $clog2(Readers);
  localparam int unsigned Banks = 2 ** BankBits;
  localparam int unsigned BankRows = CtuSize / Banks;
  localparam int unsigned BankAddrBits = $clog2(BankRows);
  localparam int unsigned BankSelBits = (Banks > 1) ? BankBits : 1;
  localparam int unsigned BusBytes = Cfg.AxiDataBits / 8;
  localparam int unsigned Narrow = BusBytes;
  localparam int unsigned Wide = BusBytes / 2;
  localparam int unsigned EntryBits = 128;
  localparam int unsigned EntriesPerBeat = Cfg.AxiDataBits / EntryBits;
  localparam int unsigned MaxQp = 51;

  typedef logic [CtuSize-1:0][Cfg.SampleBits-1:0] row_t;

  // Tag fields, as tme_win_fetch forms them
  logic beat_buffer;
  logic [5:0] beat_row;
  logic beat_last_row;
  logic beat_qp;
  logic [1:0] beat_field_row;
  logic beat_field_last;

  assign beat_buffer = beat_i.tag[0];
  assign beat_row = beat_i.tag[6:1];
  assign beat_last_row = beat_i.tag[7];
  assign beat_qp = beat_i.tag[QpTagBit];
  assign beat_field_row = beat_i.tag[2:1];
  assign beat_field_last = beat_i.tag[3];

  // QP byte of the beat, clamped to 51
  logic [7:0] qp_byte;
  logic [5:0] qp_value;

  assign qp_byte  = beat_i.data[8*int'(beat_i.tag[$clog2(BusBytes):1])+:8];
  assign qp_value = (qp_byte > 8'(MaxQp)) ? 6'(MaxQp) : qp_byte[5:0];

  // Buffer state
  logic [Buffers-1:0] src_in_q;
  logic [Buffers-1:0] qp_in_q;
  logic [Buffers-1:0] field_in_q;
  logic [Buffers-1:0] fill_q;
  logic [Buffers-1:0][5:0] fill_row_q;
  row_t [Buffers-1:0] fill_data_q;
  logic [Buffers-1:0][6:0] cols_q;

  logic row_write;
  logic row_write_q;
  logic [Buffers-1:0] fill_go;
  logic row_buffer_q;
  logic [5:0] row_number_q;
  logic row_last_q;
  row_t row_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_in_q <= '0;
      qp_in_q <= '0;
      field_in_q <= '0;
      src_err_o <= '0;
      field_err_o <= '0;
      qp_o <= '0;
      temporal_o <= '0;
      ctu_x_o <= '0;
      ctu_y_o <= '0;
      fill_q <= '0;
      fill_row_q <= '0;
      cols_q <= '0;
    end else if (job_start_i) begin
      src_in_q <= '0;
      qp_in_q <= '0;
      field_in_q <= '0;
      fill_q <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        // Bottom fill after the last picture row
        if (row_write_q && row_last_q && row_buffer_q == 1'(buffer)) begin
          if (row_number_q == 6'd63) begin
            src_in_q[buffer] <= 1'b1;
          end else begin
            fill_q[buffer] <= 1'b1;
            fill_row_q[buffer] <= row_number_q + 1'b1;
          end
        end else if (fill_go[buffer]) begin
          fill_row_q[buffer] <= fill_row_q[buffer] + 1'b1;
          if (fill_row_q[buffer] == 6'd63) begin
            fill_q[buffer]   <= 1'b0;
            src_in_q[buffer] <= 1'b1;
          end
        end

        if (src_beat_i && beat_buffer == 1'(buffer)) begin
          if (beat_i.err) src_err_o[buffer] <= 1'b1;
          if (beat_qp) begin
            qp_in_q[buffer] <= 1'b1;
            qp_o[buffer] <= qp_value;
          end
        end

        if (field_beat_i && beat_buffer == 1'(buffer)) begin
          if (beat_i.err) field_err_o[buffer] <= 1'b1;
          if (beat_i.last && beat_field_last) field_in_q[buffer] <= 1'b1;
          for (int entry = 0; entry < int'(EntriesPerBeat); entry++) begin
            int index;
            int unit;
            index = int'(beat_i.beat) * int'(EntriesPerBeat) + entry;
            // Entry 1 and 3 of rows 4cy+1 and 4cy+3, entry 2 of row 4cy+2
            unit  = -1;
            case ({
              beat_field_row, 2'(index)
            })
              4'b00_01: unit = int'(UnitQ0);
              4'b00_11: unit = int'(UnitQ1);
              4'b01_10: unit = int'(UnitD);
              4'b10_01: unit = int'(UnitQ2);
              4'b10_11: unit = int'(UnitQ3);
              default:  ;
            endcase
            if (unit >= 0 && index < 4 &&
                BlockColCountBits'({ctu_x_o[buffer], 2'(index)}) < block_cols_i) begin
              // Entry bytes 0 to 7 hold the two MVs, byte 8 the valid bits
              temporal_o[buffer][unit].mv <= beat_i.data[EntryBits*entry+:2*$bits(qmv_t)];
              temporal_o[buffer][unit].valid <= beat_i.data[EntryBits*entry+2*$bits(qmv_t)+:2];
            end
          end
        end

        if ((no_field_i && no_field_buffer_i == 1'(buffer))) field_in_q[buffer] <= 1'b1;

        if (alloc_i && alloc_buffer_i == 1'(buffer)) begin
          src_in_q[buffer] <= 1'b0;
          qp_in_q[buffer] <= 1'b0;
          field_in_q[buffer] <= 1'b0;
          src_err_o[buffer] <= 1'b0;
          field_err_o[buffer] <= 1'b0;
          temporal_o[buffer] <= '0;
          ctu_x_o[buffer] <= alloc_ctu_x_i;
          ctu_y_o[buffer] <= alloc_ctu_y_i;
          cols_q[buffer] <= (width_i - WidthBits'({alloc_ctu_x_i, 6'd0}) > WidthBits'(CtuSize)) ?
              7'(CtuSize) : 7'(width_i - WidthBits'({alloc_ctu_x_i, 6'd0}));
        end
      end
    end
  end

  assign ready_o = src_in_q & qp_in_q & field_in_q;

  // Row assembly
  row_t row_q;
  row_t merged;

  always_comb begin
    for (int col = 0; col < CtuSize; col++) begin
      // The small build has no 10-bit jobs, so its words are cut to 8 bits
      logic [Cfg.SampleBits-1:0] sample;
      merged[col] = row_q[col];
      if (bit10_i) begin
        sample = beat_i.data[16*(col%Wide)+:Cfg.SampleBits];
        if (col / Wide == int'(beat_i.beat)) merged[col] = sample;
      end else begin
        sample = '0;
        sample[7:0] = beat_i.data[8*(col%Narrow)+:8];
        if (col / Narrow == int'(beat_i.beat)) merged[col] = sample;
      end
    end
  end

  assign row_write = src_beat_i && !beat_qp && beat_i.last;

  always_ff @(posedge clk_i) begin
    if (src_beat_i && !beat_qp) row_q <= merged;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_write_q <= 1'b0;
    end else begin
      row_write_q <= row_write && !job_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_write) begin
      row_buffer_q <= beat_buffer;
      row_number_q <= beat_row;
      row_last_q   <= beat_last_row;
      row_data_q   <= merged;
    end
  end

  // Right edge padding, then the row or the bottom fill into its buffer
  row_t padded;
  logic [6:0] row_cols;

  assign row_cols = cols_q[row_buffer_q];

  always_comb begin
    for (int col = 0; col < CtuSize; col++) begin
      padded[col] = (col >= int'(row_cols)) ? row_data_q[6'(row_cols-1'b1)] : row_data_q[col];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (row_write_q && row_last_q && row_buffer_q == 1'(buffer)) fill_data_q[buffer] <= padded;
    end
  end

  // Bank of a row and the row within its bank
  function automatic logic [BankSelBits-1:0] row_bank(logic [5:0] row);
    return BankSelBits'(row & 6'(Banks - 1));
  endfunction

  function automatic logic [BankAddrBits-1:0] row_addr(logic [5:0] row);
    return BankAddrBits'(row >> BankBits);
  endfunction

  // Lookup of the next reads. A reader is blocked when a reader before it asks for its bank,
  // which equals the grant in fixed order, since a reader refused for a bank leaves that bank to
  // an earlier reader of it.
  logic [Readers-1:0] next_blocked;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      next_blocked[reader] = 1'b0;
      for (int other = 0; other < reader; other++) begin
        if (rd_next_en_i[other] && row_bank(
                rd_next_row_i[other]
            ) == row_bank(
                rd_next_row_i[reader]
            )) begin
          next_blocked[reader] = 1'b1;
        end
      end
    end
  end

  logic [Readers-1:0] en_q;
  logic [Readers-1:0] blocked_q;
  logic [Readers-1:0][Banks-1:0] claim_q;
  logic [Readers-1:0][BankSelBits-1:0] bank_q;
  logic [Readers-1:0][BankAddrBits-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= '0;
      blocked_q <= '0;
      claim_q <= '0;
    end else begin
      en_q <= rd_next_en_i;
      blocked_q <= next_blocked;
      for (int reader = 0; reader < Readers; reader++) begin
        claim_q[reader] <= Banks'(1) << row_bank(rd_next_row_i[reader]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < Readers; reader++) begin
      bank_q[reader] <= row_bank(rd_next_row_i[reader]);
      addr_q[reader] <= row_addr(rd_next_row_i[reader]);
    end
  end

  // Grants and RAM reads
  logic [Banks-1:0] read_bank;
  logic [Banks-1:0][BankAddrBits-1:0] read_addr;

  assign rd_gnt_o = en_q & ~blocked_q;

  always_comb begin
    read_bank = '0;
    read_addr = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (rd_gnt_o[reader] && claim_q[reader][bank]) begin
          read_bank[bank] = 1'b1;
          read_addr[bank] = read_addr[bank] | addr_q[reader];
        end
      end
    end
  end

  // Write ports. A landing row always takes its bank, and a bottom fill waits while a row or the
  // fill of the other buffer writes the same bank.
  localparam int unsigned BankEntries = 2 ** BankSelBits;

  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][BankAddrBits:0] write_addr;
  row_t [Banks-1:0] write_data;

  always_comb begin
    bank_write = '0;
    write_addr = '0;
    write_data = '0;
    fill_go = '0;
    if (row_write_q) begin
      bank_write[row_bank(row_number_q)] = 1'b1;
      write_addr[row_bank(row_number_q)] = {row_buffer_q, row_addr(row_number_q)};
      write_data[row_bank(row_number_q)] = padded;
    end
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (fill_q[buffer] && !bank_write[row_bank(fill_row_q[buffer])]) begin
        fill_go[buffer] = 1'b1;
        bank_write[row_bank(fill_row_q[buffer])] = 1'b1;
        write_addr[row_bank(fill_row_q[buffer])] = {1'(buffer), row_addr(fill_row_q[buffer])};
        write_data[row_bank(fill_row_q[buffer])] = fill_data_q[buffer];
      end
    end
  end

  // Banks, each holding its rows of both buffers. Past the last bank the read index selects zeros.
  row_t [BankEntries-1:0] bank_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    tme_ram_1r1w #(
        .Depth(Buffers * BankRows),
        .Width(CtuSize * Cfg.SampleBits)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (bank_write[bank]),
        .wr_addr_i(write_addr[bank]),
        .wr_data_i(write_data[bank]),
        .rd_en_i  (read_bank[bank]),
        .rd_addr_i({rd_buffer_i, read_addr[bank]}),
        .rd_data_o(bank_data[bank])
    );

    a_buffers_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_write[bank] && read_bank[bank] |-> write_addr[bank][BankAddrBits] != rd_buffer_i)
    else $error("tme_win_src: writer and reader meet on buffer %0d bank %0d", rd_buffer_i, bank);
  end

  for (genvar bank = Banks; bank < BankEntries; bank++) begin : g_pad
    assign bank_data[bank] = '0;
  end

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(row_write_q && row_buffer_q == 1'(buffer) && fill_q[buffer]))
    else $error("tme_win_src: row write during the bottom fill of buffer %0d", buffer);
  end

  logic [Readers-1:0][BankSelBits-1:0] rd_bank_q;

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_gnt_o[reader]) rd_bank_q[reader] <= bank_q[reader];
    end
  end

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      rd_data_o[reader] = bank_data[rd_bank_q[reader]];
    end
  end

  // Checks
  for (genvar reader = 0; reader < Readers; reader++) begin : g_check
    a_presented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_en_i[reader] |-> en_q[reader] && rd_row_i[reader] == $past(
        rd_next_row_i[reader]
    ))
    else $error("tme_win_src: reader %0d reads other than it presented", reader);

    for (genvar other = 0; other < reader; other++) begin : g_pair
      a_banks_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rd_gnt_o[reader] && rd_gnt_o[other] |-> bank_q[reader] != bank_q[other])
      else $error("tme_win_src: readers %0d and %0d granted on one bank", other, reader);
    end
  end

  a_read_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i != '0 |-> src_in_q[rd_buffer_i])
  else $error("tme_win_src: read of buffer %0d before its source is in", rd_buffer_i);

endmodule
