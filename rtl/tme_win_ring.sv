// Full-precision ring of one lane. Every strip fetched for the lane takes the
// next slot in turn, and a strip that a search window reaches also takes the
// next slot of the lane's H ring in tme_hv, which is mirrored here so that a
// strip is only fetched when both have room. A slot is a set of
// one-port RAM banks of one strip row per word, written as rows land and read
// later by refinement. Each slot keeps the landed and error bits that the fetch tokens
// and marks are settled from.
module tme_win_ring
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned SlotBits = $clog2(Cfg.FullSlots),
    localparam int unsigned HSlotBits = $clog2(Cfg.HSlots),
    localparam int unsigned RowBits = $clog2(full_rows(Cfg)),
    localparam int unsigned Banks = Cfg.FmeRate / 64,
    localparam int unsigned BankRowBits = $clog2((full_rows(Cfg) + Banks - 1) / Banks)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    input logic [      WidthBits-1:0] width_i,
    input logic                       bit10_i,
    input logic [CtuColCountBits-1:0] ctu_cols_i,
    input logic [     CtuColBits-1:0] tile_first_i,
    input logic [     CtuColBits-1:0] tile_last_i,

    // Slot for the next strip, and whether it takes an H slot as well
    output logic                  alloc_ready_o,
    input  logic                  alloc_i,
    input  logic                  alloc_h_i,
    input  logic [CtuColBits-1:0] alloc_strip_i,
    input  logic [CtuRowBits-1:0] alloc_ctu_y_i,
    output logic [  SlotBits-1:0] alloc_slot_o,

    // Release after the search and after the refinement of a CTU
    input logic                  search_done_i,
    input logic                  window_done_i,
    input logic [CtuColBits-1:0] done_ctu_x_i,
    input logic [CtuRowBits-1:0] done_ctu_y_i,
    input logic [CtuColBits-1:0] window_ctu_x_i,
    input logic [CtuRowBits-1:0] window_ctu_y_i,

    // Returning strip beat, tagged with its slot, row and last-row flag
    input logic                      beat_valid_i,
    input logic [      SlotBits-1:0] beat_slot_i,
    input logic [       RowBits-1:0] beat_row_i,
    input logic                      beat_last_row_i,
    input logic [               1:0] beat_index_i,
    input logic                      beat_end_i,
    input logic                      beat_err_i,
    input logic [AxiMaxDataBits-1:0] beat_data_i,

    // Where the beat's strip sits, for the copy sent to tme_hv
    output logic                  beat_h_o,
    output logic [ HSlotBits-1:0] beat_h_slot_o,
    output logic [CtuColBits-1:0] beat_strip_o,
    output logic [CtuRowBits-1:0] beat_ctu_y_o,

    // Windows of the CTU waiting for its token and of the CTU waiting for its
    // mark, a cycle after the CTU is presented
    input  logic [CtuColBits-1:0] search_ctu_x_i,
    input  logic [CtuRowBits-1:0] search_ctu_y_i,
    output logic                  search_landed_o,
    output logic                  search_err_o,
    input  logic [CtuColBits-1:0] refine_ctu_x_i,
    input  logic [CtuRowBits-1:0] refine_ctu_y_i,
    output logic                  refine_landed_o,
    output logic                  refine_err_o,

    // Some CTU from the window pointer to the one waiting for its mark is still
    // refined, for the check that no slot is written under a reader
    input logic refining_i,

    // Landed slots for refinement, and a read port per bank of every slot, one strip row a
    // cycle after the request
    output logic [Cfg.FullSlots-1:0] slot_ready_o,
    output logic [Cfg.FullSlots-1:0][CtuColBits-1:0] slot_strip_o,
    output logic [Cfg.FullSlots-1:0][CtuRowBits-1:0] slot_ctu_y_o,
    input logic [Cfg.FullSlots-1:0][Banks-1:0] rd_en_i,
    input logic [Cfg.FullSlots-1:0][Banks-1:0][BankRowBits-1:0] rd_row_i,
    output logic [Cfg.FullSlots-1:0][Banks-1:0][StripCols-1:0][Cfg.SampleBits-1:0] rd_data_o
);

  localparam int unsigned Slots = Cfg.FullSlots;
  localparam int unsigned HSlots = Cfg.HSlots;
  localparam int unsigned Side = Cfg.RangeX / StripCols;
  localparam int unsigned BusBytes = Cfg.AxiDataBits / 8;
  localparam int unsigned Narrow = BusBytes;
  localparam int unsigned Wide = BusBytes / 2;

  // Tables cover every slot number, so a slot index never reads past them.
  // Entries from Slots up are never written and stay zero.
  localparam int unsigned SlotRange = 1 << SlotBits;
  localparam int unsigned HSlotRange = 1 << HSlotBits;

  typedef logic [StripCols-1:0][Cfg.SampleBits-1:0] row_t;

  // Slot tables
  logic [SlotRange-1:0] valid_q;
  logic [SlotRange-1:0] landed_q;
  logic [SlotRange-1:0] err_q;
  logic [SlotRange-1:0][CtuColBits-1:0] strip_q;
  logic [SlotRange-1:0][CtuRowBits-1:0] ctu_y_q;
  logic [SlotRange-1:0] h_use_q;
  logic [SlotRange-1:0][HSlotBits-1:0] h_slot_q;
  logic [SlotBits-1:0] next_q;
  logic [HSlotRange-1:0] h_valid_q;
  logic [HSlotRange-1:0][CtuColBits-1:0] h_strip_q;
  logic [HSlotRange-1:0][CtuRowBits-1:0] h_ctu_y_q;
  logic [HSlotBits-1:0] h_next_q;

  logic done_last_col;
  logic window_last_col;
  logic strip_landed;

  // A strip waits for its slots, so a fetch never writes a slot that is still read. At a
  // tile-row change the last CTU of the row above can still hold its whole refinement window,
  // and with rings smaller than the tile build's the first strips of the new row wait for it.
  assign alloc_ready_o = !valid_q[next_q] && !(alloc_h_i && h_valid_q[h_next_q]);
  assign alloc_slot_o = next_q;
  assign done_last_col = done_ctu_x_i == tile_last_i;
  assign window_last_col = window_ctu_x_i == tile_last_i;
  assign strip_landed = beat_valid_i && beat_end_i && beat_last_row_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      landed_q <= '0;
      err_q <= '0;
      strip_q <= '0;
      ctu_y_q <= '0;
      h_use_q <= '0;
      h_slot_q <= '0;
      next_q <= '0;
      h_valid_q <= '0;
      h_strip_q <= '0;
      h_ctu_y_q <= '0;
      h_next_q <= '0;
    end else if (job_start_i) begin
      valid_q <= '0;
      landed_q <= '0;
      next_q <= '0;
      h_valid_q <= '0;
      h_next_q <= '0;
    end else begin
      // A strip leaves the refinement window of every later CTU once the CTU
      // Side + 1 columns to its right is done, and the search window one
      // column earlier. The last column of a tile row frees the whole row.
      for (int slot = 0; slot < Slots; slot++) begin
        if (window_done_i && valid_q[slot] && ctu_y_q[slot] == window_ctu_y_i &&
            (window_last_col ||
             (CtuColBits + 1)'(strip_q[slot]) + (CtuColBits + 1)'(Side + 1) <=
             (CtuColBits + 1)'(window_ctu_x_i))) begin
          valid_q[slot]  <= 1'b0;
          landed_q[slot] <= 1'b0;
        end
      end
      for (int slot = 0; slot < HSlots; slot++) begin
        if (search_done_i && h_valid_q[slot] && h_ctu_y_q[slot] == done_ctu_y_i &&
            (done_last_col ||
             (CtuColBits + 1)'(h_strip_q[slot]) + (CtuColBits + 1)'(Side) <=
             (CtuColBits + 1)'(done_ctu_x_i))) begin
          h_valid_q[slot] <= 1'b0;
        end
      end

      if (beat_valid_i && beat_err_i) err_q[beat_slot_i] <= 1'b1;
      if (strip_landed) landed_q[beat_slot_i] <= 1'b1;

      if (alloc_i) begin
        valid_q[next_q] <= 1'b1;
        landed_q[next_q] <= 1'b0;
        err_q[next_q] <= 1'b0;
        strip_q[next_q] <= alloc_strip_i;
        ctu_y_q[next_q] <= alloc_ctu_y_i;
        h_use_q[next_q] <= alloc_h_i;
        h_slot_q[next_q] <= h_next_q;
        next_q <= (next_q == SlotBits'(Slots - 1)) ? '0 : next_q + 1'b1;
        if (alloc_h_i) begin
          h_valid_q[h_next_q] <= 1'b1;
          h_strip_q[h_next_q] <= alloc_strip_i;
          h_ctu_y_q[h_next_q] <= alloc_ctu_y_i;
          h_next_q <= (h_next_q == HSlotBits'(HSlots - 1)) ? '0 : h_next_q + 1'b1;
        end
      end
    end
  end

  assign beat_h_o = h_use_q[beat_slot_i];
  assign beat_h_slot_o = h_slot_q[beat_slot_i];
  assign beat_strip_o = strip_q[beat_slot_i];
  assign beat_ctu_y_o = ctu_y_q[beat_slot_i];

  // Window checks. Strips outside the picture count as landed.
  function automatic logic [1:0] window(logic [CtuColBits-1:0] ctu_x, logic [CtuRowBits-1:0] ctu_y,
                                        int unsigned reach);
    logic all_landed;
    logic any_err;
    all_landed = 1'b1;
    any_err = 1'b0;
    for (int offset = -int'(reach); offset <= int'(reach); offset++) begin
      int   strip;
      logic found;
      strip = int'(ctu_x) + offset;
      found = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (valid_q[slot] && landed_q[slot] && ctu_y_q[slot] == ctu_y &&
            int'(strip_q[slot]) == strip) begin
          found = 1'b1;
          any_err |= err_q[slot];
        end
      end
      if (strip >= 0 && strip < int'(ctu_cols_i) && !found) all_landed = 1'b0;
    end
    return {all_landed, any_err};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      {search_landed_o, search_err_o} <= '0;
      {refine_landed_o, refine_err_o} <= '0;
    end else begin
      {search_landed_o, search_err_o} <= window(search_ctu_x_i, search_ctu_y_i, Side);
      {refine_landed_o, refine_err_o} <= window(refine_ctu_x_i, refine_ctu_y_i, Side + 1);
    end
  end

  // Row assembly. The columns right of the picture in the last strip take
  // the last picture column.
  row_t row_q;
  row_t merged;
  logic [6:0] cols;
  logic [WidthBits-1:0] cols_left;

  assign cols_left = width_i - WidthBits'({beat_strip_o, 6'd0});
  assign cols = (cols_left > WidthBits'(StripCols)) ? 7'(StripCols) : cols_left[6:0];

  always_comb begin
    for (int col = 0; col < StripCols; col++) begin
      // The small build has no 10-bit jobs, so its words are cut to 8 bits
      logic [Cfg.SampleBits-1:0] sample;
      merged[col] = row_q[col];
      if (bit10_i) begin
        sample = beat_data_i[16*(col%Wide)+:Cfg.SampleBits];
        if (col / Wide == int'(beat_index_i)) merged[col] = sample;
      end else begin
        sample = '0;
        sample[7:0] = beat_data_i[8*(col%Narrow)+:8];
        if (col / Narrow == int'(beat_index_i)) merged[col] = sample;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) row_q <= merged;
  end

  logic write_q;
  logic [SlotBits-1:0] write_slot_q;
  logic [RowBits-1:0] write_row_q;
  logic [6:0] write_cols_q;
  row_t write_data_q;
  row_t padded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= beat_valid_i && beat_end_i && !job_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && beat_end_i) begin
      write_slot_q <= beat_slot_i;
      write_row_q  <= beat_row_i;
      write_cols_q <= cols;
      write_data_q <= merged;
    end
  end

  always_comb begin
    for (int col = 0; col < StripCols; col++) begin
      padded[col] = (col >= int'(write_cols_q)) ? write_data_q[6'(write_cols_q-1'b1)] :
          write_data_q[col];
    end
  end

  // Slots
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_ready_o[slot] = valid_q[slot] && landed_q[slot];
      slot_strip_o[slot] = strip_q[slot];
      slot_ctu_y_o[slot] = ctu_y_q[slot];
    end
  end

  // Rows are interleaved over the banks of a slot (row r in bank r mod Banks), so that the
  // refinement loaders of a lane, which read different banks in every cycle, never meet.
  localparam int unsigned BankBits = $clog2(Banks);

  logic [RowBits-1:0] write_bank;
  logic [BankRowBits-1:0] write_addr;

  assign write_bank = write_row_q & RowBits'(Banks - 1);
  assign write_addr = BankRowBits'(write_row_q >> BankBits);

  // The edge padding and the fan-out to every macro of the ring do not fit one cycle, so each
  // slot registers its own copy of the padded row, address and bank enables, and the RAM write
  // comes a cycle after write_q. Readers only reach a slot long after it has landed.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic [Banks-1:0] bank_write_q;
    logic [BankRowBits-1:0] slot_addr_q;
    row_t slot_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_write_q <= '0;
      end else begin
        for (int bank = 0; bank < Banks; bank++) begin
          bank_write_q[bank] <= write_q && write_slot_q == SlotBits'(slot) &&
              write_bank == RowBits'(bank);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_q && write_slot_q == SlotBits'(slot)) begin
        slot_addr_q <= write_addr;
        slot_data_q <= padded;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic write;
      logic read;

      assign write = bank_write_q[bank];
      assign read  = rd_en_i[slot][bank];

      tme_ram_sp #(
          .Depth((full_rows(Cfg) + Banks - 1) / Banks),
          .Width(StripCols * Cfg.SampleBits)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (write || read),
          .we_i   (write),
          .addr_i (write ? slot_addr_q : rd_row_i[slot][bank]),
          .wdata_i(slot_data_q),
          .rdata_o(rd_data_o[slot][bank])
      );

      a_no_meeting :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
      else $error("tme_win_ring: writer and reader meet on slot %0d bank %0d", slot, bank);
    end
  end

  // Checks
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_ready_o)
  else $error("tme_win_ring: strip fetched without a free slot");

  a_beat_to_fetched_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> valid_q[beat_slot_i] && !landed_q[beat_slot_i])
  else $error("tme_win_ring: beat for slot %0d that is not waiting for data", beat_slot_i);

`ifndef SYNTHESIS
  // What each slot holds, as its rows are written. A strip is held while a CTU from the window
  // pointer to the CTU waiting for its mark reaches it with its refinement window, and a slot
  // that holds such a strip must not take the rows of another one.
  logic [SlotRange-1:0] content_q;
  logic [SlotRange-1:0][CtuColBits-1:0] content_strip_q;
  logic [SlotRange-1:0][CtuRowBits-1:0] content_ctu_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      content_q <= '0;
      content_strip_q <= '0;
      content_ctu_y_q <= '0;
    end else if (job_start_i) begin
      content_q <= '0;
    end else if (write_q) begin
      content_q[write_slot_q] <= 1'b1;
      content_strip_q[write_slot_q] <= strip_q[write_slot_q];
      content_ctu_y_q[write_slot_q] <= ctu_y_q[write_slot_q];
    end
  end

  function automatic logic held(logic [CtuColBits-1:0] strip, logic [CtuRowBits-1:0] ctu_y);
    int row_first;
    int row_last;
    if (!refining_i || ctu_y < window_ctu_y_i || ctu_y > refine_ctu_y_i) return 1'b0;
    row_first = (ctu_y == window_ctu_y_i) ? int'(window_ctu_x_i) : int'(tile_first_i);
    row_last  = (ctu_y == refine_ctu_y_i) ? int'(refine_ctu_x_i) : int'(tile_last_i);
    if (int'(strip) - int'(Side + 1) > row_first) row_first = int'(strip) - int'(Side + 1);
    if (int'(strip) + int'(Side + 1) < row_last) row_last = int'(strip) + int'(Side + 1);
    return row_first <= row_last;
  endfunction

  a_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
                   write_q && content_q[write_slot_q] &&
                   (content_strip_q[write_slot_q] != strip_q[write_slot_q] ||
                    content_ctu_y_q[write_slot_q] != ctu_y_q[write_slot_q]) |->
                   !held(
      content_strip_q[write_slot_q], content_ctu_y_q[write_slot_q]
  ))
  else
    $error(
        "tme_win_ring: slot %0d written while strip %0d of CTU row %0d is still read",
        write_slot_q,
        content_strip_q[write_slot_q],
        content_ctu_y_q[write_slot_q]
    );
`endif

  for (genvar slot = 0; slot < Slots; slot++) begin : g_read_check
    a_read_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i[slot] != '0 |-> landed_q[slot])
    else $error("tme_win_ring: read of slot %0d before it landed", slot);
  end

endmodule
