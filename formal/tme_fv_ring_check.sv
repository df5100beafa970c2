// Properties of the ring slots of tme_win_ring, for the prover and the simulator
//
// A CTU whose window the ring reports as landed holds the slots of that window until the CTU is
// released: the refinement window (Side + 1 strips either side) until its window-done, and the
// search window (Side strips) and their H ring slots until its search-done. One CTU of each kind,
// picked as it is reported, is followed. Its slots must stay valid and landed with the same strip,
// so none is refilled, and no row write may still be on its way into them, so a reader that starts
// on the report sees every row. Releases come in tile scan from the first CTU of the job's tile,
// and a CTU is released for refinement only after it is released for search.
module tme_fv_ring_check
  import tme_pkg::*;
#(
    parameter  int unsigned Slots       = 6,
    parameter  int unsigned HSlots      = 4,
    parameter  int unsigned Side        = 1,
    parameter  bit          CheckRefine = 1'b1,
    parameter  bit          CheckSearch = 1'b1,
    localparam int unsigned SlotBits    = $clog2(Slots),
    localparam int unsigned HSlotBits   = $clog2(HSlots),
    localparam int unsigned SlotRange   = 1 << SlotBits,
    localparam int unsigned HSlotRange  = 1 << HSlotBits
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       job_start_i,
    input logic [CtuColCountBits-1:0]                 ctu_cols_i,
    input logic [     CtuColBits-1:0]                 tile_first_i,
    input logic [     CtuColBits-1:0]                 tile_last_i,
    input logic                                       alloc_ready_i,
    input logic                                       alloc_i,
    input logic                                       alloc_h_i,
    input logic [     CtuColBits-1:0]                 alloc_strip_i,
    input logic [     CtuRowBits-1:0]                 alloc_ctu_y_i,
    input logic                                       search_done_i,
    input logic                                       window_done_i,
    input logic [     CtuColBits-1:0]                 done_ctu_x_i,
    input logic [     CtuRowBits-1:0]                 done_ctu_y_i,
    input logic [     CtuColBits-1:0]                 window_ctu_x_i,
    input logic [     CtuRowBits-1:0]                 window_ctu_y_i,
    input logic                                       refining_i,
    input logic                                       beat_valid_i,
    input logic [       SlotBits-1:0]                 beat_slot_i,
    input logic [     CtuColBits-1:0]                 search_ctu_x_i,
    input logic [     CtuRowBits-1:0]                 search_ctu_y_i,
    input logic                                       search_landed_i,
    input logic [     CtuColBits-1:0]                 refine_ctu_x_i,
    input logic [     CtuRowBits-1:0]                 refine_ctu_y_i,
    input logic                                       refine_landed_i,
    input logic [      SlotRange-1:0]                 valid_i,
    input logic [      SlotRange-1:0]                 landed_i,
    input logic [      SlotRange-1:0][CtuColBits-1:0] strip_i,
    input logic [      SlotRange-1:0][CtuRowBits-1:0] ctu_y_i,
    input logic [      SlotRange-1:0]                 h_use_i,
    input logic [      SlotRange-1:0][ HSlotBits-1:0] h_slot_i,
    input logic [     HSlotRange-1:0]                 h_valid_i,
    input logic [     HSlotRange-1:0][CtuColBits-1:0] h_strip_i,
    input logic [     HSlotRange-1:0][CtuRowBits-1:0] h_ctu_y_i,
    input logic                                       write_i,
    input logic [       SlotBits-1:0]                 write_slot_i
);

  typedef struct packed {
    logic [CtuRowBits-1:0] y;
    logic [CtuColBits-1:0] x;
  } ctu_t;

  // Tile scan, with y first
  function automatic logic before_or_at(ctu_t a, ctu_t b);
    return {a.y, a.x} <= {b.y, b.x};
  endfunction

  function automatic logic in_tile(logic [CtuColBits-1:0] x);
    return x >= tile_first_i && x <= tile_last_i;
  endfunction

  logic refine_pick;
  logic start_q;
  logic search_pick;
  ctu_t refine_ctu_q;
  ctu_t search_ctu_q;
  ctu_t window_next_q;
  ctu_t done_next_q;
  logic window_last_col;
  logic done_last_col;

  // Followed CTUs and their slots
  logic refine_held_q;
  ctu_t refine_tracked_q;
  logic [Slots-1:0] refine_slots_q;
  logic search_held_q;
  ctu_t search_tracked_q;
  logic [Slots-1:0] search_slots_q;

`ifndef FORMAL
  always @(negedge clk_i) begin
    refine_pick <= 1'($urandom_range(7) == 0);
    search_pick <= 1'($urandom_range(7) == 0);
  end
`endif

  assign window_last_col = window_next_q.x == tile_last_i;
  assign done_last_col   = done_next_q.x == tile_last_i;

  // Slots of a window at the current state, and whether every strip of it inside the picture
  // was found
  function automatic logic [Slots:0] window_slots(ctu_t ctu, int unsigned reach);
    logic [Slots-1:0] found;
    logic complete;
    found = '0;
    complete = 1'b1;
    for (int offset = -int'(reach); offset <= int'(reach); offset++) begin
      int   strip;
      logic here;
      strip = int'(ctu.x) + offset;
      here  = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (valid_i[slot] && landed_i[slot] && ctu_y_i[slot] == ctu.y &&
            int'(strip_i[slot]) == strip) begin
          found[slot] = 1'b1;
          here = 1'b1;
        end
      end
      if (strip >= 0 && strip < int'(ctu_cols_i) && !here) complete = 1'b0;
    end
    return {complete, found};
  endfunction

  logic [Slots:0] refine_window;
  logic [Slots:0] search_window;
  logic refine_capture;
  logic search_capture;

  assign refine_window = window_slots(refine_ctu_q, Side + 1);
  assign search_window = window_slots(search_ctu_q, Side);
  // The window reports are registered, so they are stale in the cycle after a job start
  assign refine_capture = refine_pick && !refine_held_q && refine_landed_i && !job_start_i && !start_q &&
      in_tile(refine_ctu_q.x) && before_or_at(window_next_q, refine_ctu_q);
  assign search_capture = search_pick && !search_held_q && search_landed_i && !job_start_i && !start_q &&
      in_tile(search_ctu_q.x) && before_or_at(done_next_q, search_ctu_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      refine_ctu_q <= '0;
      search_ctu_q <= '0;
      window_next_q <= '0;
      done_next_q <= '0;
      refine_held_q <= 1'b0;
      refine_tracked_q <= '0;
      refine_slots_q <= '0;
      search_held_q <= 1'b0;
      search_tracked_q <= '0;
      search_slots_q <= '0;
    end else begin
      start_q <= job_start_i;
      refine_ctu_q <= '{x: refine_ctu_x_i, y: refine_ctu_y_i};
      search_ctu_q <= '{x: search_ctu_x_i, y: search_ctu_y_i};
      if (job_start_i) begin
        window_next_q <= '{y: '0, x: tile_first_i};
        done_next_q   <= '{y: '0, x: tile_first_i};
        refine_held_q <= 1'b0;
        search_held_q <= 1'b0;
      end else begin
        if (window_done_i) begin
          window_next_q <= window_last_col ? '{y: window_next_q.y + 1'b1, x: tile_first_i} :
              '{y: window_next_q.y, x: window_next_q.x + 1'b1};
          if (refine_held_q && window_next_q == refine_tracked_q) refine_held_q <= 1'b0;
        end
        if (search_done_i) begin
          done_next_q <= done_last_col ? '{y: done_next_q.y + 1'b1, x: tile_first_i} :
              '{y: done_next_q.y, x: done_next_q.x + 1'b1};
          if (search_held_q && done_next_q == search_tracked_q) search_held_q <= 1'b0;
        end
        if (refine_capture && !(window_done_i && window_next_q == refine_ctu_q)) begin
          refine_held_q <= 1'b1;
          refine_tracked_q <= refine_ctu_q;
          refine_slots_q <= refine_window[Slots-1:0];
        end
        if (search_capture && !(search_done_i && done_next_q == search_ctu_q)) begin
          search_held_q <= 1'b1;
          search_tracked_q <= search_ctu_q;
          search_slots_q <= search_window[Slots-1:0];
        end
      end
    end
  end

  // Checked conditions. A slot is only filled when it is not valid, so one that stays valid keeps
  // its strip and its H slot. Every strip of a search window of the tile must own an H slot.
  logic refine_complete;
  logic search_complete;
  logic refine_kept;
  logic search_kept;
  logic refine_written;
  logic search_mirrored;

  assign refine_complete = !refine_capture || refine_window[Slots];
  assign search_complete = !search_capture || search_window[Slots];

  always_comb begin
    refine_kept = 1'b1;
    search_kept = 1'b1;
    refine_written = 1'b1;
    search_mirrored = 1'b1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (refine_held_q && refine_slots_q[slot]) begin
        if (!valid_i[slot] || !landed_i[slot]) refine_kept = 1'b0;
      end
      if ((refine_held_q && refine_slots_q[slot] || refine_capture && refine_window[slot]) &&
          write_i && write_slot_i == SlotBits'(slot)) begin
        refine_written = 1'b0;
      end
      if (search_held_q && search_slots_q[slot]) begin
        if (!valid_i[slot] || !landed_i[slot]) search_kept = 1'b0;
        if (!h_use_i[slot] || !h_valid_i[h_slot_i[slot]] ||
            h_strip_i[h_slot_i[slot]] != strip_i[slot] ||
            h_ctu_y_i[h_slot_i[slot]] != ctu_y_i[slot]) begin
          search_mirrored = 1'b0;
        end
      end
    end
  end

  // What the proof assumes of tme_win and the lanes: a strip inside the picture and within reach
  // of the tile is fetched once per job and CTU row, and takes an H slot exactly when a search
  // window of the tile reaches it. Beats land in a fetched slot that is still waiting, releases
  // follow the tile scan, and refining_i is high while a CTU released for search still waits for
  // its refinement release.
  logic env_ok;
  logic env_cols_ok;
  logic fetched_before;
  logic alloc_ok;
  logic refining_ok;
  logic [CtuColBits+1:0] strip_wide;

  always_comb begin
    fetched_before = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (valid_i[slot] && strip_i[slot] == alloc_strip_i && ctu_y_i[slot] == alloc_ctu_y_i) begin
        fetched_before = 1'b1;
      end
    end
  end

  assign strip_wide = (CtuColBits + 2)'(alloc_strip_i);
  assign alloc_ok = alloc_ready_i && !fetched_before &&
      CtuColCountBits'(alloc_strip_i) < ctu_cols_i &&
      strip_wide + (CtuColBits + 2)'(Side + 1) >= (CtuColBits + 2)'(tile_first_i) &&
      strip_wide <= (CtuColBits + 2)'(tile_last_i) + (CtuColBits + 2)'(Side + 1) &&
      alloc_h_i == (strip_wide + (CtuColBits + 2)'(Side) >= (CtuColBits + 2)'(tile_first_i) &&
                    strip_wide <= (CtuColBits + 2)'(tile_last_i) + (CtuColBits + 2)'(Side));
  assign refining_ok = job_start_i || refining_i || !window_done_i && window_next_q == done_next_q;

  assign env_cols_ok = ctu_cols_i != '0 && tile_first_i <= tile_last_i &&
      CtuColCountBits'(tile_last_i) < ctu_cols_i &&
      CtuColCountBits'(tile_last_i - tile_first_i) < CtuColCountBits'(MaxTileCtuCols);
  assign env_ok = (!alloc_i || alloc_ok) && refining_ok &&
      (!beat_valid_i || valid_i[beat_slot_i] && !landed_i[beat_slot_i]) &&
      window_ctu_y_i == window_next_q.y && window_ctu_x_i == window_next_q.x &&
      done_ctu_y_i == done_next_q.y && done_ctu_x_i == done_next_q.x &&
      (!window_done_i || job_start_i || !before_or_at(done_next_q, window_next_q)) &&
      (!search_done_i || job_start_i || !(done_last_col && done_next_q.y == '1));

`ifdef FORMAL
  localparam int unsigned SmallCols = 6;
  localparam int unsigned SmallRows = 4;

  logic started_q = 1'b0;
  logic job_seen_q = 1'b0;
  logic [CtuColCountBits-1:0] cols_q;
  logic [CtuColBits-1:0] tile_first_q;
  logic [CtuColBits-1:0] tile_last_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (rst_ni && job_start_i) job_seen_q <= 1'b1;
    cols_q <= ctu_cols_i;
    tile_first_q <= tile_first_i;
    tile_last_q <= tile_last_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (env_ok);
      assume (env_cols_ok);
      // Pictures of up to SmallCols CTU columns and SmallRows CTU rows, in any tile
      assume (ctu_cols_i <= CtuColCountBits'(SmallCols) &&
              (!alloc_i || alloc_ctu_y_i < CtuRowBits'(SmallRows)));
      assume (!search_done_i || job_start_i ||
              !(done_last_col && done_next_q.y == CtuRowBits'(SmallRows - 1)));
      if (started_q && !job_start_i) begin
        assume (ctu_cols_i == cols_q && tile_first_i == tile_first_q && tile_last_i == tile_last_q);
      end
      // The release pointers leave reset at column 0, as with the reset value of the tile
      if (!job_seen_q && !job_start_i) assume (tile_first_i == '0);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CheckRefine) begin
        assert (refine_complete);
        assert (refine_kept);
        assert (refine_written);
      end
      if (CheckSearch) begin
        assert (search_complete);
        assert (search_kept);
        assert (search_mirrored);
      end
    end
  end
`else
  a_refine_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_complete);

  a_search_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_complete);

  a_refine_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_kept);

  a_search_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_kept);

  a_refine_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_written);

  a_search_mirrored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_mirrored);

  // What the proof assumes of tme_win and the lanes
  a_environment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  logic job_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_seen_q <= 1'b0;
    else if (job_start_i) job_seen_q <= 1'b1;
  end

  a_cols :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_seen_q |-> env_cols_ok);

  a_cols_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_seen_q && !job_start_i |-> $stable(ctu_cols_i) && $stable(tile_first_i) &&
      $stable(tile_last_i));

  // CTUs followed to their release, so that a run without any fails
  int unsigned checks = 0;

  always @(posedge clk_i) begin
    if (rst_ni && !job_start_i && refine_held_q && window_done_i &&
        window_next_q == refine_tracked_q) begin
      checks++;
    end
  end

  final begin
    $display("tme_fv_ring_check: %0d CTUs followed to their refinement release", checks);
    if (checks == 0) $error("tme_fv_ring_check: no CTU was followed to its release");
  end
`endif

endmodule
