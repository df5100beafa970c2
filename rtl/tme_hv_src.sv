// Truncated source CTUs of one lane, double buffered, and the source block
// of the current unit. Each buffer keeps the 64x64 CTU and its 32x32
// decimated copy for D. Rows below the picture are filled with the last
// picture row after it lands, one row per cycle, and a buffer becomes ready
// once that fill is done.
module tme_hv_src
  import tme_pkg::*;
#(
    localparam int unsigned Dim = QuarterSize
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    // Row write from the beat intake, right edge already padded
    input logic                                 wr_valid_i,
    input logic                                 wr_buffer_i,
    input logic [           5:0]                wr_row_i,
    input logic                                 wr_last_i,
    input logic [CtuColBits-1:0]                wr_ctu_x_i,
    input logic [CtuRowBits-1:0]                wr_ctu_y_i,
    input logic [   CtuSize-1:0][TruncBits-1:0] wr_data_i,

    // Which buffer holds a CTU, and whether it is complete
    input  logic [CtuColBits-1:0] find_ctu_x_i,
    input  logic [CtuRowBits-1:0] find_ctu_y_i,
    output logic                  find_ready_o,
    output logic                  find_buffer_o,

    // The search of a CTU is over
    input logic                  release_i,
    input logic [CtuColBits-1:0] release_ctu_x_i,
    input logic [CtuRowBits-1:0] release_ctu_y_i,

    // Block row load, shifted into the block three cycles later
    input logic       load_valid_i,
    input logic       load_buffer_i,
    input logic       load_decimated_i,
    input logic       load_half_i,
    input logic [5:0] load_row_i,

    output logic [Dim-1:0][Dim-1:0][TruncBits-1:0] block_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned DRows = CtuSize / 2;

  typedef logic [CtuSize-1:0][TruncBits-1:0] row_t;
  typedef logic [Dim-1:0][TruncBits-1:0] line_t;

  function automatic line_t decimate(row_t row);
    line_t line;
    for (int col = 0; col < Dim; col++) line[col] = row[2*col];
    return line;
  endfunction

  // Buffer state
  logic [Buffers-1:0] held_q;
  logic [Buffers-1:0] busy_q;
  logic [Buffers-1:0] complete_q;
  logic [Buffers-1:0][CtuColBits-1:0] ctu_x_q;
  logic [Buffers-1:0][CtuRowBits-1:0] ctu_y_q;
  logic [Buffers-1:0] fill_q;
  logic [Buffers-1:0][5:0] fill_row_q;
  row_t [Buffers-1:0] fill_data_q;
  logic [Buffers-1:0] found;
  logic [Buffers-1:0] freed;

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      found[buffer] = held_q[buffer] && ctu_x_q[buffer] == find_ctu_x_i &&
          ctu_y_q[buffer] == find_ctu_y_i;
      freed[buffer] = release_i && held_q[buffer] && ctu_x_q[buffer] == release_ctu_x_i &&
          ctu_y_q[buffer] == release_ctu_y_i;
    end
  end

  assign find_buffer_o = found[1];
  assign find_ready_o  = |(found & complete_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      busy_q <= '0;
      complete_q <= '0;
      ctu_x_q <= '0;
      ctu_y_q <= '0;
      fill_q <= '0;
      fill_row_q <= '0;
    end else if (job_start_i) begin
      held_q <= '0;
      busy_q <= '0;
      complete_q <= '0;
      fill_q <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (freed[buffer]) busy_q[buffer] <= 1'b0;

        if (wr_valid_i && wr_buffer_i == 1'(buffer)) begin
          if (wr_row_i == '0) begin
            held_q[buffer] <= 1'b1;
            busy_q[buffer] <= 1'b1;
            ctu_x_q[buffer] <= wr_ctu_x_i;
            ctu_y_q[buffer] <= wr_ctu_y_i;
            complete_q[buffer] <= 1'b0;
          end
          if (wr_last_i) begin
            if (wr_row_i == 6'd63) begin
              complete_q[buffer] <= 1'b1;
            end else begin
              fill_q[buffer] <= 1'b1;
              fill_row_q[buffer] <= wr_row_i + 1'b1;
            end
          end
        end else if (fill_q[buffer]) begin
          fill_row_q[buffer] <= fill_row_q[buffer] + 1'b1;
          if (fill_row_q[buffer] == 6'd63) begin
            fill_q[buffer] <= 1'b0;
            complete_q[buffer] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (wr_valid_i && wr_last_i && wr_buffer_i == 1'(buffer)) begin
        fill_data_q[buffer] <= wr_data_i;
      end
    end
  end

  // Memories
  row_t  [Buffers-1:0] full_data;
  line_t [Buffers-1:0] half_data;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    logic write;
    logic [5:0] write_row;
    row_t write_data;
    logic read;

    assign write = (wr_valid_i && wr_buffer_i == 1'(buffer)) || fill_q[buffer];
    assign write_row = fill_q[buffer] ? fill_row_q[buffer] : wr_row_i;
    assign write_data = fill_q[buffer] ? fill_data_q[buffer] : wr_data_i;
    assign read = load_valid_i && load_buffer_i == 1'(buffer);

    tme_ram_sp #(
        .Depth(CtuSize),
        .Width(CtuSize * TruncBits)
    ) u_full (
        .clk_i  (clk_i),
        .en_i   (write || (read && !load_decimated_i)),
        .we_i   (write),
        .addr_i (write ? write_row : load_row_i),
        .wdata_i(write_data),
        .rdata_o(full_data[buffer])
    );

    tme_ram_sp #(
        .Depth(DRows),
        .Width(Dim * TruncBits)
    ) u_decimated (
        .clk_i  (clk_i),
        .en_i   ((write && !write_row[0]) || (read && load_decimated_i)),
        .we_i   (write && !write_row[0]),
        .addr_i (write ? write_row[5:1] : load_row_i[4:0]),
        .wdata_i(decimate(write_data)),
        .rdata_o(half_data[buffer])
    );

    a_no_meeting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
    else $error("tme_hv_src: writer and reader meet on buffer %0d", buffer);

    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(wr_valid_i && wr_buffer_i == 1'(buffer) && fill_q[buffer]))
    else $error("tme_hv_src: row write during the bottom fill of buffer %0d", buffer);

    a_reuse_after_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_valid_i && wr_buffer_i == 1'(buffer) && wr_row_i == '0 |-> !busy_q[buffer])
    else $error("tme_hv_src: buffer %0d written before its release", buffer);
  end

  // Block of the current unit, loaded from the top down
  logic [2:0] load_q;
  logic load_buffer_q;
  logic load_decimated_q;
  logic load_half_q;
  line_t line_q;
  line_t line_d_q;
  logic [Dim-1:0][Dim-1:0][TruncBits-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q <= {load_q[1:0], load_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    load_buffer_q <= load_buffer_i;
    load_decimated_q <= load_decimated_i;
    load_half_q <= load_half_i;
    if (load_decimated_q) line_q <= half_data[load_buffer_q];
    else if (load_half_q) line_q <= full_data[load_buffer_q][CtuSize-1:Dim];
    else line_q <= full_data[load_buffer_q][Dim-1:0];
    line_d_q <= line_q;
    if (load_q[2]) block_q <= {line_d_q, block_q[Dim-1:1]};
  end

  assign block_o = block_q;

  // Checks
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> $onehot(freed))
  else
    $error(
        "tme_hv_src: release of CTU (%0d,%0d) that no buffer holds",
        release_ctu_x_i,
        release_ctu_y_i
    );

  a_load_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_valid_i |-> complete_q[load_buffer_i])
  else $error("tme_hv_src: block load from an incomplete buffer");

endmodule
