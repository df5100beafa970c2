// H/V unit of one lane. Strip rows are truncated into the H ring and source
// rows into a double buffer, and the sequencer's commands move a 32x32
// reference array over them: a reload takes 32 rows from H, a move down takes
// rows from H and a move sideways takes columns from the V ring. Every command
// becomes micro-ops, one per cycle, that run through a fixed pipeline of
// address, RAM and extraction stages to the array, so a shift costs one cycle
// whatever its latency. Transposition pushes H rows of a strip through the
// same array and writes the columns that fall out into V.
module tme_hv
  import tme_pkg::*;
  import tme_hv_pkg::*;
#(
    parameter tme_cfg_t    Cfg  = TmeCfgSmall,
    parameter int unsigned Lane = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t job_i,
    input logic job_start_i,
    input logic abort_i,

    input logic     beat_valid_i,
    input hv_beat_t beat_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  arr_cmd_t cmd_i,

    output logic                                                      sad_valid_o,
    output logic      [           1:0]                                sad_pass_o,
    output cand_tag_t                                                 sad_tag_o,
    output logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_ref_o,
    output logic      [Cfg.SadDim-1:0][Cfg.SadDim-1:0][TruncBits-1:0] sad_src_o
);

  localparam int unsigned Dim = QuarterSize;
  localparam int unsigned Passes = Cfg.SadPasses;
  localparam int unsigned HSlotBits = $clog2(Cfg.HSlots);
  localparam int unsigned VSlotBits = $clog2(Cfg.VSlots);

  typedef logic [Dim-1:0][TruncBits-1:0] line_t;

  // One cycle of array work. Down reads rows y and y_b of H at window column
  // x. Right and Left read columns x and x_b of V at window row y. The
  // transposition kinds read row y of strip tr_strip and write the line that
  // leaves the array as column out_col of block out_block.
  typedef struct packed {
    uop_kind_e             kind;
    logic                  two;
    logic                  decimate;
    coord_t                x;
    coord_t                x_b;
    coord_t                y;
    coord_t                y_b;
    logic [CtuRowBits-1:0] ctu_y;
    logic                  tr_in;
    logic [CtuColBits-1:0] tr_strip;
    logic                  tr_half;
    logic                  out;
    logic [VSlotBits-1:0]  out_slot;
    logic [4:0]            out_col;
    logic [3:0]            out_block;
    logic                  eval;
    cand_tag_t             tag;
    logic                  load;
    logic                  load_buffer;
    logic                  load_half;
    logic [5:0]            load_row;
  } uop_t;

  // Job geometry
  coord_t last_col;
  coord_t last_row;
  logic [CtuColBits-1:0] last_strip;

  assign last_col   = coord_t'(job_i.width) - 1'b1;
  assign last_row   = coord_t'(job_i.height) - 1'b1;
  assign last_strip = CtuColBits'(job_i.ctu_cols - 1'b1);

  // Beat intake and stores
  logic src_valid;
  logic src_buffer;
  logic [5:0] src_row;
  logic src_last;
  logic [CtuColBits-1:0] src_ctu_x;
  logic [CtuRowBits-1:0] src_ctu_y;
  logic [CtuSize-1:0][TruncBits-1:0] src_data;
  logic h_valid;
  logic [HSlotBits-1:0] h_slot;
  logic [7:0] h_row;
  logic [CtuColBits-1:0] h_strip;
  logic [CtuRowBits-1:0] h_ctu_y;
  logic [StripCols-1:0][TruncBits-1:0] h_data;

  tme_hv_intake #(
      .Cfg(Cfg)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .width_i     (job_i.width),
      .bit10_i     (job_i.bit10),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .src_valid_o (src_valid),
      .src_buffer_o(src_buffer),
      .src_row_o   (src_row),
      .src_last_o  (src_last),
      .src_ctu_x_o (src_ctu_x),
      .src_ctu_y_o (src_ctu_y),
      .src_data_o  (src_data),
      .h_valid_o   (h_valid),
      .h_slot_o    (h_slot),
      .h_row_o     (h_row),
      .h_strip_o   (h_strip),
      .h_ctu_y_o   (h_ctu_y),
      .h_data_o    (h_data)
  );

  // Commands
  logic find_ready;
  logic find_buffer;
  logic [CtuColBits-1:0] find_ctu_x;
  logic [CtuRowBits-1:0] find_ctu_y;
  logic release_ctu;
  logic v_alloc;
  logic [CtuColBits-1:0] v_alloc_strip;
  logic [CtuRowBits-1:0] v_alloc_ctu_y;
  logic [VSlotBits-1:0] v_alloc_slot;
  logic pipe_busy;
  logic issue_valid;
  uop_t issue;

  tme_hv_cmd #(
      .Cfg  (Cfg),
      .Lane (Lane),
      .uop_t(uop_t)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .abort_i        (abort_i),
      .ctu_cols_i     (job_i.ctu_cols),
      .tile_first_i   (job_i.tile_first_col),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .find_ctu_x_o   (find_ctu_x),
      .find_ctu_y_o   (find_ctu_y),
      .find_ready_i   (find_ready),
      .find_buffer_i  (find_buffer),
      .release_o      (release_ctu),
      .v_alloc_o      (v_alloc),
      .v_alloc_strip_o(v_alloc_strip),
      .v_alloc_ctu_y_o(v_alloc_ctu_y),
      .v_alloc_slot_i (v_alloc_slot),
      .pipe_busy_i    (pipe_busy),
      .issue_valid_o  (issue_valid),
      .issue_o        (issue)
  );

  // Address pipeline
  logic addr_valid;
  uop_t addr;
  logic h_read;
  logic [7:0] h_row_a;
  logic [7:0] h_row_b;
  logic [CtuColBits-1:0] h_strip_a;
  logic [CtuColBits-1:0] h_strip_b;
  logic [6:0] h_rotate;
  logic [5:0] h_left;
  logic [5:0] h_right;
  logic [6:0] h_edge;
  logic v_read;
  logic [WidthBits-2:0] v_col_a;
  logic [WidthBits-2:0] v_col_b;
  logic [2:0] v_block;
  logic [4:0] v_rotate;
  uop_t arr;
  logic arr_valid;

  tme_hv_addr #(
      .Cfg  (Cfg),
      .uop_t(uop_t)
  ) u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .last_col_i   (last_col),
      .last_row_i   (last_row),
      .last_strip_i (last_strip),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .busy_o       (pipe_busy),
      .addr_valid_o (addr_valid),
      .addr_o       (addr),
      .h_read_o     (h_read),
      .h_row_a_o    (h_row_a),
      .h_row_b_o    (h_row_b),
      .h_strip_a_o  (h_strip_a),
      .h_strip_b_o  (h_strip_b),
      .h_rotate_o   (h_rotate),
      .h_left_o     (h_left),
      .h_right_o    (h_right),
      .h_edge_o     (h_edge),
      .v_read_o     (v_read),
      .v_col_a_o    (v_col_a),
      .v_col_b_o    (v_col_b),
      .v_block_o    (v_block),
      .v_rotate_o   (v_rotate),
      .arr_valid_o  (arr_valid),
      .arr_o        (arr)
  );

  // Rings and source
  line_t h_line_a;
  line_t h_line_b;
  line_t v_line_a;
  line_t v_line_b;
  logic v_write;
  logic [VSlotBits-1:0] v_write_slot;
  logic [4:0] v_write_pair;
  logic [2:0] v_write_block;
  line_t [1:0] v_write_data;
  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] array;
  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] block;

  tme_hv_hring #(
      .Cfg(Cfg)
  ) u_hring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .wr_valid_i   (h_valid),
      .wr_slot_i    (h_slot),
      .wr_row_i     (h_row),
      .wr_strip_i   (h_strip),
      .wr_ctu_y_i   (h_ctu_y),
      .wr_data_i    (h_data),
      .rd_valid_i   (h_read),
      .rd_two_i     (addr.two),
      .rd_ctu_y_i   (addr.ctu_y),
      .rd_strip_a_i (h_strip_a),
      .rd_strip_b_i (h_strip_b),
      .rd_row_a_i   (h_row_a),
      .rd_row_b_i   (h_row_b),
      .rd_rotate_i  (h_rotate),
      .rd_decimate_i(addr.decimate),
      .rd_left_i    (h_left),
      .rd_right_i   (h_right),
      .rd_edge_i    (h_edge),
      .line_a_o     (h_line_a),
      .line_b_o     (h_line_b)
  );

  tme_hv_vring #(
      .Cfg(Cfg)
  ) u_vring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start_i),
      .alloc_i      (v_alloc),
      .alloc_strip_i(v_alloc_strip),
      .alloc_ctu_y_i(v_alloc_ctu_y),
      .alloc_slot_o (v_alloc_slot),
      .wr_valid_i   (v_write),
      .wr_slot_i    (v_write_slot),
      .wr_pair_i    (v_write_pair),
      .wr_block_i   (v_write_block),
      .wr_data_i    (v_write_data),
      .rd_valid_i   (v_read),
      .rd_two_i     (addr.two),
      .rd_ctu_y_i   (addr.ctu_y),
      .rd_col_a_i   (v_col_a),
      .rd_col_b_i   (v_col_b),
      .rd_block_i   (v_block),
      .rd_rotate_i  (v_rotate),
      .rd_decimate_i(addr.decimate),
      .line_a_o     (v_line_a),
      .line_b_o     (v_line_b)
  );

  tme_hv_src u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .wr_valid_i      (src_valid),
      .wr_buffer_i     (src_buffer),
      .wr_row_i        (src_row),
      .wr_last_i       (src_last),
      .wr_ctu_x_i      (src_ctu_x),
      .wr_ctu_y_i      (src_ctu_y),
      .wr_data_i       (src_data),
      .find_ctu_x_i    (find_ctu_x),
      .find_ctu_y_i    (find_ctu_y),
      .find_ready_o    (find_ready),
      .find_buffer_o   (find_buffer),
      .release_i       (release_ctu),
      .release_ctu_x_i (cmd_i.ctu_x),
      .release_ctu_y_i (cmd_i.ctu_y),
      .load_valid_i    (addr_valid && addr.load && !job_start_i && !abort_i),
      .load_buffer_i   (addr.load_buffer),
      .load_decimated_i(addr.decimate),
      .load_half_i     (addr.load_half),
      .load_row_i      (addr.load_row),
      .block_o         (block)
  );

  // Array stage
  line_t leaving;
  line_t pair_even_q;

  always_comb begin
    for (int index = 0; index < Dim; index++) begin
      leaving[index] = (arr.kind == UopTrUp) ? array[0][index] : array[index][0];
    end
  end

  tme_hv_array u_array (
      .clk_i        (clk_i),
      .shift_up_i   (arr_valid && (arr.kind == UopDown || arr.kind == UopTrUp)),
      .shift_left_i (arr_valid && (arr.kind == UopRight || arr.kind == UopTrLeft)),
      .shift_right_i(arr_valid && arr.kind == UopLeft),
      .two_i        (arr.two),
      .line_a_i     ((arr.kind == UopRight || arr.kind == UopLeft) ? v_line_a : h_line_a),
      .line_b_i     ((arr.kind == UopRight || arr.kind == UopLeft) ? v_line_b : h_line_b),
      .array_o      (array)
  );

  // Transposed columns leave in pairs, the even one held for a cycle
  always_ff @(posedge clk_i) begin
    if (arr_valid && arr.out && !arr.out_col[0]) pair_even_q <= leaving;
  end

  assign v_write       = arr_valid && arr.out && arr.out_col[0];
  assign v_write_slot  = arr.out_slot;
  assign v_write_pair  = {arr.out_block[0], arr.out_col[4:1]};
  assign v_write_block = arr.out_block[3:1];
  assign v_write_data  = {leaving, pair_even_q};

  // Output to the absolute-difference array, one quadrant per pass in the
  // small build
  logic out_valid_q;
  logic [1:0] out_pass_q;
  cand_tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
      out_tag_q   <= '0;
    end else if (job_start_i || abort_i) begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
    end else if (arr_valid && arr.eval) begin
      out_valid_q <= 1'b1;
      out_pass_q  <= '0;
      out_tag_q   <= arr.tag;
    end else if (out_valid_q && out_pass_q != 2'(Passes - 1)) begin
      out_pass_q <= out_pass_q + 1'b1;
    end else begin
      out_valid_q <= 1'b0;
      out_pass_q  <= '0;
    end
  end

  if (Passes == 1) begin : g_whole
    assign sad_ref_o = array;
    assign sad_src_o = block;
  end else begin : g_quadrants
    localparam int unsigned Half = Dim / 2;

    always_comb begin
      for (int row = 0; row < Half; row++) begin
        for (int col = 0; col < Half; col++) begin
          sad_ref_o[row][col] = out_pass_q[1] ?
              (out_pass_q[0] ? array[row+Half][col+Half] : array[row+Half][col]) :
              (out_pass_q[0] ? array[row][col+Half] : array[row][col]);
          sad_src_o[row][col] = out_pass_q[1] ?
              (out_pass_q[0] ? block[row+Half][col+Half] : block[row+Half][col]) :
              (out_pass_q[0] ? block[row][col+Half] : block[row][col]);
        end
      end
    end
  end

  assign sad_valid_o = out_valid_q;
  assign sad_pass_o  = out_pass_q;
  assign sad_tag_o   = out_tag_q;

  // The job and the last stage carry more than this unit reads
  logic unused_fields;
  assign unused_fields = ^{job_i, addr, arr};

  // Checks
  // From the transposition of a CTU until its release is taken and the pipeline is empty, the
  // search reads the strips of the CTU's window from both rings. A slot that holds such a strip
  // must not take the rows or columns of another one.
`ifndef SYNTHESIS
  localparam int unsigned Side = Cfg.RangeX / StripCols;
  localparam int unsigned HSlotRange = 1 << HSlotBits;
  localparam int unsigned VSlotRange = 1 << VSlotBits;

  logic search_on_q;
  logic release_seen_q;
  logic [CtuColBits-1:0] search_x_q;
  logic [CtuRowBits-1:0] search_y_q;
  logic [HSlotRange-1:0] h_content_q;
  logic [HSlotRange-1:0][CtuColBits-1:0] h_content_strip_q;
  logic [HSlotRange-1:0][CtuRowBits-1:0] h_content_ctu_y_q;
  logic [VSlotRange-1:0][CtuColBits-1:0] v_owner_strip_q;
  logic [VSlotRange-1:0][CtuRowBits-1:0] v_owner_ctu_y_q;
  logic [VSlotRange-1:0] v_content_q;
  logic [VSlotRange-1:0][CtuColBits-1:0] v_content_strip_q;
  logic [VSlotRange-1:0][CtuRowBits-1:0] v_content_ctu_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_on_q <= 1'b0;
      release_seen_q <= 1'b0;
      search_x_q <= '0;
      search_y_q <= '0;
      h_content_q <= '0;
      h_content_strip_q <= '0;
      h_content_ctu_y_q <= '0;
      v_owner_strip_q <= '0;
      v_owner_ctu_y_q <= '0;
      v_content_q <= '0;
      v_content_strip_q <= '0;
      v_content_ctu_y_q <= '0;
    end else if (job_start_i) begin
      search_on_q <= 1'b0;
      release_seen_q <= 1'b0;
      h_content_q <= '0;
      v_content_q <= '0;
    end else begin
      if (abort_i) begin
        search_on_q <= 1'b0;
        release_seen_q <= 1'b0;
      end else if (cmd_valid_i && cmd_ready_o && cmd_i.op == ArrTranspose) begin
        search_on_q <= 1'b1;
        release_seen_q <= 1'b0;
        search_x_q <= cmd_i.ctu_x;
        search_y_q <= cmd_i.ctu_y;
      end else if (release_ctu) begin
        release_seen_q <= 1'b1;
      end else if (release_seen_q && !pipe_busy) begin
        search_on_q <= 1'b0;
        release_seen_q <= 1'b0;
      end
      if (h_valid) begin
        h_content_q[h_slot] <= 1'b1;
        h_content_strip_q[h_slot] <= h_strip;
        h_content_ctu_y_q[h_slot] <= h_ctu_y;
      end
      if (v_alloc) begin
        v_owner_strip_q[v_alloc_slot] <= v_alloc_strip;
        v_owner_ctu_y_q[v_alloc_slot] <= v_alloc_ctu_y;
      end
      if (v_write) begin
        v_content_q[v_write_slot] <= 1'b1;
        v_content_strip_q[v_write_slot] <= v_owner_strip_q[v_write_slot];
        v_content_ctu_y_q[v_write_slot] <= v_owner_ctu_y_q[v_write_slot];
      end
    end
  end

  function automatic logic held(logic [CtuColBits-1:0] strip, logic [CtuRowBits-1:0] ctu_y);
    return search_on_q && ctu_y == search_y_q && int'(strip) + int'(Side) >= int'(search_x_q) &&
        int'(strip) <= int'(search_x_q) + int'(Side);
  endfunction

  a_h_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
                   h_valid && h_content_q[h_slot] && (h_content_strip_q[h_slot] != h_strip ||
                   h_content_ctu_y_q[h_slot] != h_ctu_y) |->
                   !held(
      h_content_strip_q[h_slot], h_content_ctu_y_q[h_slot]
  ))
  else
    $error(
        "tme_hv lane %0d: H slot %0d written while strip %0d of CTU row %0d is searched",
        Lane,
        h_slot,
        h_content_strip_q[h_slot],
        h_content_ctu_y_q[h_slot]
    );

  a_v_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
                   v_write && v_content_q[v_write_slot] &&
                   (v_content_strip_q[v_write_slot] != v_owner_strip_q[v_write_slot] ||
                    v_content_ctu_y_q[v_write_slot] != v_owner_ctu_y_q[v_write_slot]) |->
                   !held(
      v_content_strip_q[v_write_slot], v_content_ctu_y_q[v_write_slot]
  ))
  else
    $error(
        "tme_hv lane %0d: V slot %0d written while strip %0d of CTU row %0d is searched",
        Lane,
        v_write_slot,
        v_content_strip_q[v_write_slot],
        v_content_ctu_y_q[v_write_slot]
    );
`endif

  a_pass_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arr_valid && arr.eval |-> !(out_valid_q && out_pass_q != 2'(Passes - 1)))
  else $error("tme_hv lane %0d: evaluation overlaps the passes of the one before", Lane);

  a_array_quiet_in_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_q && out_pass_q != 2'(Passes - 1) |-> !arr_valid ||
                   arr.kind == UopHold)
  else $error("tme_hv lane %0d: array moved during the passes of a candidate", Lane);

endmodule
