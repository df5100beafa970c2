// Unit testbench of tme_win_read against a direct model of the ring, the lookup and the grant
module tb_win_read #(
    parameter bit Large = 1'b0,
    parameter bit Tile  = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Tile ? TmeCfgTile : Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int Slots = Cfg.FullSlots;
  localparam int Bits = Cfg.SampleBits;
  localparam int Banks = Cfg.FmeRate / 64;
  localparam int Requesters = Banks;
  localparam int Rows = full_rows(Cfg);
  localparam int BankRows = (Rows + Banks - 1) / Banks;
  localparam int BankRowBits = $clog2(BankRows);
  localparam int Above = Cfg.RangeY + FmeMarginLeft;
  localparam int Samples = 16;
  localparam int HalfPeriod = 5;
  localparam int PhaseCycles = 3000;
  localparam int DrainCycles = 8;
  localparam int MaxReports = 20;

  typedef enum int {
    PhaseMixed,
    PhaseEdges,
    PhaseConflicts,
    PhaseLanding,
    PhaseUnmade,
    PhaseTile,
    PhaseCount
  } phase_e;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [WidthBits-1:0] width = WidthBits'(200);
  logic [HeightBits-1:0] height = HeightBits'(150);
  logic [CtuRowBits-1:0] ctu_y = CtuRowBits'(1);
  logic [Slots-1:0] slot_ready = '0;
  logic [Slots-1:0][CtuColBits-1:0] slot_strip = '0;
  logic [Slots-1:0][CtuRowBits-1:0] slot_ctu_y = '0;
  logic [Slots-1:0][Banks-1:0] ram_en;
  logic [Slots-1:0][Banks-1:0][BankRowBits-1:0] ram_row;
  logic [Slots-1:0][Banks-1:0][StripCols-1:0][Bits-1:0] ram_data;
  logic [Requesters-1:0] next_en;
  logic signed [Requesters-1:0][13:0] next_x;
  logic signed [Requesters-1:0][13:0] next_y;
  logic [Requesters-1:0] en = '0;
  logic signed [Requesters-1:0][13:0] x = '0;
  logic signed [Requesters-1:0][13:0] y = '0;
  logic [Requesters-1:0] gnt;
  logic [Requesters-1:0][Samples-1:0][Bits-1:0] data;

  tme_win_read #(
      .Cfg       (Cfg),
      .Requesters(Requesters)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .width_i     (width),
      .height_i    (height),
      .ctu_y_i     (ctu_y),
      .slot_ready_i(slot_ready),
      .slot_strip_i(slot_strip),
      .slot_ctu_y_i(slot_ctu_y),
      .ram_en_o    (ram_en),
      .ram_row_o   (ram_row),
      .ram_data_i  (ram_data),
      .next_en_i   (next_en),
      .next_x_i    (next_x),
      .next_y_i    (next_y),
      .en_i        (en),
      .x_i         (x),
      .y_i         (y),
      .gnt_o       (gnt),
      .data_o      (data)
  );

  always #(HalfPeriod) clk = ~clk;

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  // Picture content, and what a ring row holds past the picture's right edge
  function automatic logic [Bits-1:0] sample_at(int row, int column);
    int unsigned mixed;
    mixed = (row * 7919 + column * 104729 + 12345) * 2654435761;
    return Bits'(mixed >> 13);
  endfunction

  function automatic logic [Bits-1:0] junk_at(int slot, int row, int column);
    int unsigned mixed;
    mixed = (slot * 31 + row * 131 + column * 7 + 777) * 2246822519;
    return Bits'(mixed >> 11);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int ring_top();
    return int'(ctu_y) * 64 - Above;
  endfunction

  function automatic int first_row();
    return (ring_top() < 0) ? 0 : ring_top();
  endfunction

  function automatic int last_row();
    return (ring_top() + Rows - 1 > int'(height) - 1) ? int'(height) - 1 : ring_top() + Rows - 1;
  endfunction

  // Ring RAMs, one cycle from the read to its data
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int b = 0; b < Banks; b++) begin
        if (ram_en[slot][b]) begin
          int ring_row;
          int picture_row;
          ring_row = int'(ram_row[slot][b]) * Banks + b;
          picture_row = int'(slot_ctu_y[slot]) * 64 - Above + ring_row;
          if (rst_n && !slot_ready[slot])
            fail($sformatf("read of slot %0d that is not ready", slot));
          for (int column = 0; column < StripCols; column++) begin
            int picture_column;
            picture_column = int'(slot_strip[slot]) * StripCols + column;
            ram_data[slot][b][column] <= (slot_ctu_y[slot] == ctu_y &&
                                          picture_column < int'(width) &&
                                          picture_row >= first_row() &&
                                          picture_row <= last_row()) ?
                sample_at(
                picture_row, picture_column
            ) : junk_at(
                slot, ring_row, column
            );
          end
        end else begin
          ram_data[slot][b] <= 'x;
        end
      end
    end
  end

  // Slots of the ring: the strips of the CTU row from window_low to window_high in a shuffled
  // order, and one slot of another CTU row that holds the same strip number as the first
  int strips;
  int window_low;
  int window_high;
  int slot_of_strip[MaxCtuCols];
  int late_slot;

  task automatic fill_ring();
    int order[Slots];
    strips = window_high - window_low + 1;
    for (int slot = 0; slot < Slots; slot++) order[slot] = slot;
    for (int slot = Slots - 1; slot > 0; slot--) begin
      int other;
      int keep;
      other = $urandom_range(slot);
      keep = order[slot];
      order[slot] = order[other];
      order[other] = keep;
    end
    slot_ready = '0;
    for (int strip = 0; strip < strips; strip++) begin
      slot_of_strip[window_low+strip] = order[strip];
      slot_strip[order[strip]] = CtuColBits'(window_low + strip);
      slot_ctu_y[order[strip]] = ctu_y;
      slot_ready[order[strip]] = 1'b1;
    end
    if (strips < Slots) begin
      slot_strip[order[strips]] = CtuColBits'(window_low);
      slot_ctu_y[order[strips]] = ctu_y + 1'b1;
      slot_ready[order[strips]] = 1'b1;
    end
  endtask

  // Requesters. Each holds a drawn read and presents it as its next one, or presents its current
  // read again when that read is refused. In the unmade phase a requester presents its drawn read
  // whatever its grant, as the loaders do. After a refusal it then makes no read for a cycle, so
  // the read it presented may be granted and read from the RAMs with no one taking it, and it
  // presents the refused read again.
  phase_e phase = PhaseMixed;
  logic drawing = 1'b0;
  logic [Requesters-1:0] draw_en = '0;
  logic signed [Requesters-1:0][13:0] draw_x = '0;
  logic signed [Requesters-1:0][13:0] draw_y = '0;
  int shared_x;
  int shared_y;
  logic [Requesters-1:0] retry_q = '0;
  logic signed [Requesters-1:0][13:0] retry_x;
  logic signed [Requesters-1:0][13:0] retry_y;

  task automatic draw(int req);
    int low_x;
    int high_x;
    draw_en[req] <= drawing && $urandom_range(9) != 0;
    case (phase)
      PhaseEdges: begin
        if ($urandom_range(1) != 0) draw_x[req] <= 14'($urandom_range(40) - 30);
        else draw_x[req] <= 14'(int'(width) - 20 + $urandom_range(40));
        draw_y[req] <= 14'(ring_top() - 4 + $urandom_range(Rows + 8));
      end
      PhaseTile: begin
        low_x  = 64 * window_low - ((window_low == 0) ? 20 : 0);
        high_x = 64 * window_high + 48 + ((64 * window_high + 64 >= int'(width)) ? 24 : 0);
        draw_x[req] <= 14'(low_x + $urandom_range(high_x - low_x));
        draw_y[req] <= 14'(ring_top() - 4 + $urandom_range(Rows + 8));
      end
      PhaseConflicts: begin
        draw_x[req] <= 14'(shared_x + $urandom_range(60));
        draw_y[req] <= 14'(shared_y + $urandom_range(1) * Banks);
      end
      PhaseUnmade: begin
        if ($urandom_range(1) != 0) draw_x[req] <= 14'(shared_x + $urandom_range(60));
        else draw_x[req] <= 14'($urandom_range(int'(width) + 24) - 20);
        if ($urandom_range(1) != 0) draw_y[req] <= 14'(shared_y + $urandom_range(1) * Banks);
        else draw_y[req] <= 14'(ring_top() - 4 + $urandom_range(Rows + 8));
      end
      default: begin
        low_x  = -20;
        high_x = int'(width) + 4;
        draw_x[req] <= 14'(low_x + $urandom_range(high_x - low_x));
        draw_y[req] <= 14'(ring_top() - 4 + $urandom_range(Rows + 8));
      end
    endcase
  endtask

  logic unmade_phase;

  assign unmade_phase = phase == PhaseUnmade;

  always_comb begin
    for (int req = 0; req < Requesters; req++) begin
      if (retry_q[req]) begin
        next_en[req] = 1'b1;
        next_x[req]  = retry_x[req];
        next_y[req]  = retry_y[req];
      end else if (en[req] && !gnt[req] && !unmade_phase) begin
        next_en[req] = 1'b1;
        next_x[req]  = x[req];
        next_y[req]  = y[req];
      end else begin
        next_en[req] = draw_en[req];
        next_x[req]  = draw_x[req];
        next_y[req]  = draw_y[req];
      end
    end
  end

  // Model of the lookup and the grant: a presented read is granted when both strips it spans sat
  // in ready slots a cycle ahead and no requester before it presented one of those slots in the
  // same bank with both of its own strips found, whether or not either read is made
  logic [Requesters-1:0] presented = '0;
  logic [Requesters-1:0] model_found = '0;
  logic [Requesters-1:0][Slots-1:0] model_slots = '0;
  int model_bank[Requesters];

  function automatic int find_slot(int strip);
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_ready[slot] && slot_ctu_y[slot] == ctu_y && int'(slot_strip[slot]) == strip) begin
        return slot;
      end
    end
    return -1;
  endfunction

  logic [Requesters-1:0] model_gnt;
  logic [Requesters-1:0] model_unmade_block;

  always_comb begin
    logic [Banks-1:0][Slots-1:0] taken;
    logic [Banks-1:0][Slots-1:0] unmade;
    taken  = '0;
    unmade = '0;
    for (int req = 0; req < Requesters; req++) begin
      model_gnt[req] = presented[req] && model_found[req] &&
          (taken[model_bank[req]] & model_slots[req]) == '0;
      model_unmade_block[req] = (unmade[model_bank[req]] & model_slots[req]) != '0;
      if (presented[req] && model_found[req]) begin
        taken[model_bank[req]] |= model_slots[req];
        if (!en[req]) unmade[model_bank[req]] |= model_slots[req];
      end
    end
  end

  // Expected samples of the granted reads
  logic [Requesters-1:0] check_q = '0;
  int check_x[Requesters];
  int check_y[Requesters];

  // Tallies of the cases that each run must reach
  int reads = 0;
  int two_strips = 0;
  int left_edges = 0;
  int right_edges = 0;
  int clamped_rows = 0;
  int conflicts = 0;
  int not_ready = 0;
  int back_to_back = 0;
  int unmade_grants = 0;
  int unmade_blocks = 0;
  int far_reads = 0;
  logic [Requesters-1:0] granted_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Data of last cycle's grants
      for (int req = 0; req < Requesters; req++) begin
        if (check_q[req]) begin
          int row;
          row = clamp(check_y[req], first_row(), last_row());
          for (int sample = 0; sample < Samples; sample ++) begin
            logic [Bits-1:0] expected;
            expected = sample_at(row, clamp(check_x[req] + sample, 0, int'(width) - 1));
            if (data[req][sample] !== expected) begin
              fail($sformatf(
                   "requester %0d read (%0d, %0d) sample %0d: expected %0h seen %0h",
                   req,
                   check_x[req],
                   check_y[req],
                   sample,
                   expected,
                   data[req][sample]
                   ));
            end
          end
        end
      end

      // Grants against the model
      for (int req = 0; req < Requesters; req++) begin
        if (gnt[req] !== model_gnt[req]) begin
          fail($sformatf("requester %0d grant %b, model %b", req, gnt[req], model_gnt[req]));
        end
        check_q[req] <= en[req] && gnt[req];
        check_x[req] <= int'($signed(x[req]));
        check_y[req] <= int'($signed(y[req]));
        if (en[req] && gnt[req]) begin
          reads++;
          if ((int'($signed(x[req])) >>> 6) != ((int'($signed(x[req])) + Samples - 1) >>> 6))
            two_strips++;
          if (int'($signed(x[req])) < 0) left_edges++;
          if (int'($signed(x[req])) + Samples > int'(width)) right_edges++;
          if (int'($signed(y[req])) < first_row() || int'($signed(y[req])) > last_row())
            clamped_rows++;
          if (granted_q[req]) back_to_back++;
          if (int'($signed(x[req])) >= 64 * MaxTileCtuCols) far_reads++;
        end
        if (en[req] && !gnt[req] && model_found[req]) conflicts++;
        if (en[req] && !model_found[req]) not_ready++;
        if (!en[req] && gnt[req]) unmade_grants++;
        if (en[req] && model_found[req] && model_unmade_block[req]) unmade_blocks++;
      end
      granted_q <= en & gnt;

      // Lookup of the next reads, and the next reads themselves
      for (int req = 0; req < Requesters; req++) begin
        int left;
        int right;
        int first_slot;
        int second_slot;
        int row;
        left = clamp(int'($signed(next_x[req])) >>> 6, 0, (int'(width) - 1) >>> 6);
        right = clamp((int'($signed(next_x[req])) + Samples - 1) >>> 6, 0, (int'(width) - 1) >>> 6);
        first_slot = find_slot(left);
        second_slot = find_slot(right);
        row = clamp(int'($signed(next_y[req])), first_row(), last_row()) - ring_top();
        model_found[req] <= first_slot >= 0 && second_slot >= 0;
        model_slots[req] <= '0;
        if (first_slot >= 0) model_slots[req][first_slot] <= 1'b1;
        if (second_slot >= 0) model_slots[req][second_slot] <= 1'b1;
        model_bank[req] <= row % Banks;
        presented[req]  <= next_en[req];

        if (unmade_phase && en[req] && !gnt[req]) begin
          en[req] <= 1'b0;
          retry_q[req] <= 1'b1;
          retry_x[req] <= x[req];
          retry_y[req] <= y[req];
          draw(req);
        end else begin
          en[req] <= next_en[req];
          x[req] <= next_x[req];
          y[req] <= next_y[req];
          retry_q[req] <= 1'b0;
          if (!retry_q[req] && !(en[req] && !gnt[req])) draw(req);
        end
      end
    end
  end

  // Phases, each after a drain with the picture and the ring set up anew
  task automatic run_phase(phase_e which, int picture_width, int picture_height, int row,
                           int low = 0, int high = -1);
    drawing <= 1'b0;
    repeat (DrainCycles) @(posedge clk);
    draw_en <= '0;
    repeat (2) @(posedge clk);
    width  <= WidthBits'(picture_width);
    height <= HeightBits'(picture_height);
    ctu_y  <= CtuRowBits'(row);
    repeat (2) @(posedge clk);
    phase = which;
    window_low = low;
    window_high = (high < 0) ? (picture_width + StripCols - 1) / StripCols - 1 : high;
    fill_ring();
    shared_x  = $urandom_range(int'(width) - 1);
    shared_y  = ring_top() + 8 + $urandom_range(Rows - 20);
    late_slot = (which == PhaseUnmade) ? slot_of_strip[shared_x/StripCols] : slot_of_strip[0];
    if (which == PhaseLanding || which == PhaseUnmade) slot_ready[late_slot] = 1'b0;
    drawing <= 1'b1;
    for (int step = 0; step < PhaseCycles; step++) begin
      @(posedge clk);
      if ((which == PhaseLanding || which == PhaseUnmade) && step == PhaseCycles / 3) begin
        slot_ready[late_slot] <= 1'b1;
      end
    end
  endtask

  // Refinement windows of a tile's first or last CTU: the strips from Side + 1 left to Side + 1
  // right of CTU column cx of a wide picture, where inside it
  localparam int Reach = Cfg.RangeX / StripCols + 1;

  task automatic tile_phase(int picture_width, int picture_height, int row, int cx);
    int last = (picture_width + StripCols - 1) / StripCols - 1;
    run_phase(PhaseTile, picture_width, picture_height, row, (cx < Reach) ? 0 : cx - Reach,
              (cx + Reach > last) ? last : cx + Reach);
  endtask

  task automatic run_tiles();
    // Left tile's last and right tile's first CTU of a 7680-wide picture, a tile at the left
    // picture edge, a one-column tile past column 64, and a tile at the right edge of a picture
    // of 127 columns, in a CTU row past 64
    tile_phase(7680, 300, 2, 59);
    tile_phase(7680, 300, 2, 60);
    tile_phase(640, 200, 1, 0);
    tile_phase(4864, 400, 3, 70);
    tile_phase(8120, 4352, 66, 126);
    drawing <= 1'b0;
    repeat (DrainCycles) @(posedge clk);
    $display("reads %0d, past column 4096 %0d, left edge %0d, right edge %0d, clamped rows %0d",
             reads, far_reads, left_edges, right_edges, clamped_rows);
    if (reads == 0 || far_reads == 0 || left_edges == 0 || right_edges == 0 || clamped_rows == 0) begin
      fail("a case of the tile plan was not reached");
    end
    if (errors == 0) $display("TEST tb_win_read PASSED");
    else $error("TEST tb_win_read FAILED with %0d errors", errors);
    $finish;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if ($test$plusargs("tiles")) run_tiles();
    run_phase(PhaseMixed, 200, 150, 1);
    run_phase(PhaseEdges, 200, 150, 1);
    run_phase(PhaseMixed, 128, 100, 0);
    run_phase(PhaseEdges, 70, 300, 2);
    run_phase(PhaseConflicts, 250, 400, 3);
    run_phase(PhaseLanding, 300, 260, 2);
    run_phase(PhaseUnmade, 250, 400, 3);
    drawing <= 1'b0;
    repeat (DrainCycles) @(posedge clk);

    $display("reads %0d, over two strips %0d, left edge %0d, right edge %0d, clamped rows %0d",
             reads, two_strips, left_edges, right_edges, clamped_rows);
    $display("refused for a bank %0d, for a slot not ready %0d, back-to-back grants %0d",
             conflicts, not_ready, back_to_back);
    $display("grants of unmade reads %0d, reads refused for an unmade read %0d", unmade_grants,
             unmade_blocks);
    if (two_strips == 0 || left_edges == 0 || right_edges == 0 || clamped_rows == 0 ||
        not_ready == 0 || back_to_back == 0 || unmade_grants == 0 ||
        (Requesters > 1 && (conflicts == 0 || unmade_blocks == 0))) begin
      fail("a case of the test plan was not reached");
    end
    if (errors == 0) $display("TEST tb_win_read PASSED");
    else $error("TEST tb_win_read FAILED with %0d errors", errors);
    $finish;
  end

endmodule
