// Source, QP and motion-field requests of each CTU in tile scan. A CTU
// takes the next source buffer once both users have released it, then asks
// for its QP beat and its source rows on stream 0, and its field rows on
// stream 3.
module tme_win_fetch
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input job_t job_i,

    // Buffer of the next CTU
    input  logic                  buffer_free_i,
    output logic                  alloc_o,
    output logic [CtuColBits-1:0] alloc_ctu_x_o,
    output logic [CtuRowBits-1:0] alloc_ctu_y_o,

    // The CTU in this buffer reads no field entries
    output logic no_field_o,
    output logic no_field_buffer_o,

    output logic    src_valid_o,
    input  logic    src_ready_i,
    output rd_req_t src_o,

    output logic    field_valid_o,
    input  logic    field_ready_i,
    output rd_req_t field_o,

    output logic done_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataBits / 8;
  localparam int unsigned BusLog = $clog2(BusBytes);
  localparam int unsigned EntryBytes = 16;

  // The job holds while it runs, so the fetch reads a copy taken at the start
  job_t job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (start_i) begin
      job_q <= job_i;
    end
  end

  // Tags of stream 0: QpTagBit marks the QP beat, bit 0 the buffer

  typedef enum logic [1:0] {
    SrcIdle,
    SrcAlloc,
    SrcQp,
    SrcRows
  } src_state_e;

  typedef enum logic [1:0] {
    FieldIdle,
    FieldCtu,
    FieldRows
  } field_state_e;

  // Source walk
  src_state_e src_state_q;
  logic [CtuColBits-1:0] src_x_q;
  logic [CtuRowBits-1:0] src_y_q;
  logic src_buffer_q;
  logic [5:0] src_row_q;
  logic [5:0] src_last_q;
  logic [AxiAddrBits-1:0] src_addr_q;
  logic [AxiAddrBits-1:0] src_row_addr_q;
  logic [AxiAddrBits-1:0] qp_row_addr_q;
  logic [4:0] src_beats_q;
  logic src_last_col;
  logic src_last_ctu;
  logic [HeightBits-1:0] src_rows_left;
  logic [WidthBits-1:0] src_cols_left;
  logic [7:0] src_bytes;
  logic [AxiAddrBits-1:0] qp_addr;
  logic [6:0] allocated_q;

  assign src_last_col = src_x_q == job_q.tile_last_col;
  assign src_last_ctu = src_last_col && CtuRowCountBits'(src_y_q) == job_q.ctu_rows - 1'b1;
  assign src_rows_left = job_q.height - HeightBits'({src_y_q, 6'd0});
  assign src_cols_left = job_q.width - WidthBits'({src_x_q, 6'd0});
  assign src_bytes = ((src_cols_left > WidthBits'(CtuSize)) ? 8'(CtuSize) : src_cols_left[7:0]) <<
      job_q.bit10;
  assign qp_addr = qp_row_addr_q + AxiAddrBits'(src_x_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_state_q <= SrcIdle;
      src_x_q <= '0;
      src_y_q <= '0;
      src_buffer_q <= 1'b0;
      src_row_q <= '0;
      src_last_q <= '0;
      src_addr_q <= '0;
      src_row_addr_q <= '0;
      qp_row_addr_q <= '0;
      src_beats_q <= '0;
      allocated_q <= '0;
      done_o <= 1'b0;
    end else if (start_i) begin
      src_state_q <= SrcAlloc;
      src_x_q <= job_i.tile_first_col;
      src_y_q <= '0;
      src_buffer_q <= 1'b0;
      src_row_addr_q <= job_i.src_base;
      qp_row_addr_q <= job_i.qp_base;
      allocated_q <= '0;
      done_o <= 1'b0;
    end else if (stop_i) begin
      src_state_q <= SrcIdle;
    end else begin
      case (src_state_q)
        SrcAlloc: begin
          if (buffer_free_i) begin
            src_state_q <= SrcQp;
            src_row_q <= '0;
            src_last_q <= (src_rows_left > HeightBits'(CtuSize)) ? 6'(CtuSize - 1) :
                6'(src_rows_left - 1'b1);
            src_addr_q <= src_row_addr_q + AxiAddrBits'({src_x_q, 6'd0} << job_q.bit10);
            src_beats_q <= 5'((src_bytes + 8'(BusBytes - 1)) >> BusLog);
            allocated_q <= allocated_q + 1'b1;
          end
        end

        SrcQp: begin
          if (src_ready_i) src_state_q <= SrcRows;
        end

        SrcRows: begin
          if (src_ready_i) begin
            src_row_q  <= src_row_q + 1'b1;
            src_addr_q <= src_addr_q + job_q.src_stride;
            if (src_row_q == src_last_q) begin
              src_buffer_q <= !src_buffer_q;
              if (src_last_ctu) begin
                src_state_q <= SrcIdle;
                done_o <= 1'b1;
              end else begin
                src_state_q <= SrcAlloc;
                if (src_last_col) begin
                  src_x_q <= job_q.tile_first_col;
                  src_y_q <= src_y_q + 1'b1;
                  src_row_addr_q <= src_row_addr_q + (job_q.src_stride << 6);
                  qp_row_addr_q <= qp_row_addr_q + job_q.qp_stride;
                end else begin
                  src_x_q <= src_x_q + 1'b1;
                end
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  assign alloc_o = src_state_q == SrcAlloc && buffer_free_i && !start_i && !stop_i;
  assign alloc_ctu_x_o = src_x_q;
  assign alloc_ctu_y_o = src_y_q;

  assign src_valid_o = src_state_q == SrcQp || src_state_q == SrcRows;

  always_comb begin
    src_o = '0;
    if (src_state_q == SrcQp) begin
      src_o.addr = {qp_addr[AxiAddrBits-1:BusLog], BusLog'(0)};
      src_o.beats = 5'd1;
      src_o.tag[QpTagBit] = 1'b1;
      src_o.tag[BusLog:1] = qp_addr[BusLog-1:0];
      src_o.tag[0] = src_buffer_q;
    end else begin
      src_o.addr = src_addr_q;
      src_o.beats = src_beats_q;
      src_o.tag[7] = src_row_q == src_last_q;
      src_o.tag[6:1] = src_row_q;
      src_o.tag[0] = src_buffer_q;
    end
  end

  // Field walk, at most two CTUs behind the source. Rows 4cy+1 to 4cy+3
  // hold the five entries of the CTU.
  field_state_e field_state_q;
  logic [CtuColBits-1:0] field_x_q;
  logic [CtuRowBits-1:0] field_y_q;
  logic field_buffer_q;
  logic [6:0] fielded_q;
  logic [BlockRowCountBits-1:0] block_row_q;
  logic [BlockRowCountBits-1:0] block_last_q;
  logic [1:0] field_row_q;
  logic [AxiAddrBits-1:0] field_addr_q;
  logic [AxiAddrBits-1:0] field_ctu_addr_q;
  logic [4:0] field_beats_q;
  logic [BlockRowCountBits-1:0] first_block_row;
  logic [BlockRowCountBits-1:0] last_block_row;
  logic [BlockColCountBits-1:0] entries_left;
  logic [7:0] field_bytes;
  logic field_any;
  logic field_take;

  assign first_block_row = BlockRowCountBits'({field_y_q, 2'd1});
  assign last_block_row = (BlockRowCountBits'({field_y_q, 2'd3}) >= job_q.block_rows) ?
      job_q.block_rows - 1'b1 : BlockRowCountBits'({field_y_q, 2'd3});
  assign field_any = job_q.temporal && first_block_row < job_q.block_rows;
  assign entries_left = job_q.block_cols - BlockColCountBits'({field_x_q, 2'd0});
  assign field_bytes = ((entries_left > BlockColCountBits'(4)) ? 8'd4 : entries_left[7:0]) *
      8'(EntryBytes);
  assign field_take = field_state_q == FieldCtu && fielded_q != allocated_q;

  logic field_next_ctu;
  assign field_next_ctu = (field_take && !field_any) ||
      (field_state_q == FieldRows && field_ready_i && block_row_q == block_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_state_q <= FieldIdle;
      field_x_q <= '0;
      field_y_q <= '0;
      field_buffer_q <= 1'b0;
      fielded_q <= '0;
      block_row_q <= '0;
      block_last_q <= '0;
      field_row_q <= '0;
      field_addr_q <= '0;
      field_ctu_addr_q <= '0;
      field_beats_q <= '0;
    end else if (start_i) begin
      field_state_q <= FieldCtu;
      field_x_q <= job_i.tile_first_col;
      field_y_q <= '0;
      fielded_q <= '0;
      field_ctu_addr_q <= job_i.fin_base;
    end else if (stop_i) begin
      field_state_q <= FieldIdle;
    end else begin
      if (field_take) begin
        fielded_q <= fielded_q + 1'b1;
        field_buffer_q <= fielded_q[0];
        block_row_q <= first_block_row;
        block_last_q <= last_block_row;
        field_row_q <= '0;
        field_addr_q <= field_ctu_addr_q + job_q.fin_stride + AxiAddrBits'({field_x_q, 6'd0});
        field_beats_q <= 5'((field_bytes + 8'(BusBytes - 1)) >> BusLog);
        if (field_any) field_state_q <= FieldRows;
      end

      if (field_state_q == FieldRows && field_ready_i) begin
        block_row_q  <= block_row_q + 1'b1;
        field_row_q  <= field_row_q + 1'b1;
        field_addr_q <= field_addr_q + job_q.fin_stride;
        if (block_row_q == block_last_q) field_state_q <= FieldCtu;
      end

      if (field_next_ctu) begin
        if (field_x_q == job_q.tile_last_col) begin
          field_x_q <= job_q.tile_first_col;
          field_y_q <= field_y_q + 1'b1;
          field_ctu_addr_q <= field_ctu_addr_q + (job_q.fin_stride << 2);
        end else begin
          field_x_q <= field_x_q + 1'b1;
        end
      end
    end
  end

  assign no_field_o = field_take && !field_any && !start_i && !stop_i;
  assign no_field_buffer_o = fielded_q[0];

  assign field_valid_o = field_state_q == FieldRows;
  assign field_o.addr = field_addr_q;
  assign field_o.beats = field_beats_q;
  assign field_o.tag = 16'({block_row_q == block_last_q, field_row_q, field_buffer_q});

  // The job carries more than the fetch reads
  logic unused_job;
  assign unused_job = ^job_q;

  // Checks
  a_src_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop_i || start_i)
                   src_valid_o && !src_ready_i && !stop_i |=> src_valid_o && $stable(
      src_o
  ))
  else $error("tme_win_fetch: source request changed before it was taken");

  a_field_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop_i || start_i)
                   field_valid_o && !field_ready_i && !stop_i |=> field_valid_o && $stable(
      field_o
  ))
  else $error("tme_win_fetch: field request changed before it was taken");

  // The CTU counters wrap after 128 CTUs of a job, so we check their difference
  // modulo 128. The two source buffers keep it at two or less.
  a_field_behind_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 7'(allocated_q - fielded_q) <= 7'd2)
  else $error("tme_win_fetch: field walk ahead of the source or over two CTUs behind it");

endmodule
