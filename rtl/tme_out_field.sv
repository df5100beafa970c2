// Motion-field writer, one AXI4 burst per block row of a CTU
module tme_out_field
  import tme_pkg::*;
#(
    parameter tme_cfg_t Cfg = TmeCfgSmall,
    localparam int unsigned DataBits = Cfg.AxiDataBits,
    localparam int unsigned StrbBits = DataBits / 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic                                 stop_i,
    input  logic        [AxiAddrBits-1:0]        addr_i,
    input  logic        [AxiAddrBits-1:0]        stride_i,
    input  logic        [            2:0]        rows_i,
    input  logic        [            2:0]        entries_i,
    input  logic        [           15:0][127:0] entry_i,
    output axi_ax_t                              aw_o,
    output logic                                 aw_valid_o,
    input  logic                                 aw_ready_i,
    output logic        [   DataBits-1:0]        w_data_o,
    output logic        [   StrbBits-1:0]        w_strb_o,
    output logic                                 w_last_o,
    output logic                                 w_valid_o,
    input  logic                                 w_ready_i,
    input  logic        [            1:0]        b_resp_i,
    input  logic                                 b_valid_i,
    output logic                                 b_ready_o,
    output logic                                 b_done_o,
    output logic        [            5:0]        outstanding_o,
    output logic                                 wr_err_o,
    output err_report_t                          wr_err_report_o,
    output logic                                 idle_o
);

  localparam int unsigned EntriesPerBeat = DataBits / 128;
  localparam logic [2:0] AxSize = 3'($clog2(StrbBits));
  localparam logic [5:0] MaxOutstanding = 6'd32;
  localparam int unsigned RowBytesLog = 6;

  typedef logic [AxiAddrBits-1:RowBytesLog] burst_addr_t;

  // Address channel
  logic [2:0] rows_q;
  logic [2:0] entries_q;
  logic [2:0] aw_rows_q;
  logic [AxiAddrBits-1:0] aw_addr_q;
  logic aw_valid_q;
  logic aw_done;
  logic [2:0] beats;
  logic [5:0] outstanding_q;
  logic b_done;

  // Data channel
  logic [2:0] w_row_q;
  logic [2:0] w_beat_q;
  logic w_valid_q;
  logic [DataBits-1:0] w_data_q;
  logic [StrbBits-1:0] w_strb_q;
  logic w_last_q;
  logic w_load;
  logic w_row_end;
  logic b_ready_q;

  // Addresses of the bursts awaiting a response
  burst_addr_t resp_addr;
  logic resp_addr_valid;
  logic resp_addr_ready;
  logic [$clog2(32'(MaxOutstanding) + 1)-1:0] resp_addr_count;

  assign beats   = (EntriesPerBeat == 1) ? entries_q : (entries_q + 3'd1) >> 1;
  assign aw_done = aw_valid_q && aw_ready_i;
  assign b_done  = b_valid_i && b_ready_q;

  always_comb begin
    aw_o = '0;
    aw_o.id = IdWrite;
    aw_o.addr = aw_addr_q;
    aw_o.len = 8'(beats - 3'd1);
    aw_o.size = AxSize;
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = 4'b0011;
    aw_o.prot = 3'b000;
  end

  // Bursts of the CTU, no new address after a stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
      entries_q <= '0;
      aw_rows_q <= '0;
      aw_addr_q <= '0;
      aw_valid_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (start_i) begin
        rows_q <= rows_i;
        entries_q <= entries_i;
        aw_rows_q <= '0;
        aw_addr_q <= addr_i;
      end else if (aw_done) begin
        aw_valid_q <= 1'b0;
        aw_rows_q  <= aw_rows_q + 1'b1;
        aw_addr_q  <= aw_addr_q + stride_i;
      end else if (!aw_valid_q && !stop_i && aw_rows_q != rows_q &&
                   outstanding_q != MaxOutstanding) begin
        aw_valid_q <= 1'b1;
      end
      // A stop drops the rows whose address was never offered
      if (stop_i && !start_i) rows_q <= aw_rows_q + 3'(aw_valid_q);
      outstanding_q <= outstanding_q + 6'(aw_done) - 6'(b_done);
    end
  end

  // Beats of the rows whose address was accepted
  assign w_load = (!w_valid_q || w_ready_i) && (w_row_q != aw_rows_q);
  assign w_row_end = w_beat_q == beats - 3'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_row_q   <= '0;
      w_beat_q  <= '0;
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
    end else begin
      if (start_i) begin
        w_row_q  <= '0;
        w_beat_q <= '0;
      end else if (w_load) begin
        w_beat_q <= w_row_end ? '0 : w_beat_q + 1'b1;
        if (w_row_end) w_row_q <= w_row_q + 1'b1;
      end
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= w_row_end;
        for (int half = 0; half < EntriesPerBeat; half++) begin
          logic [2:0] column;
          column = 3'(EntriesPerBeat * w_beat_q + half);
          w_data_q[128*half+:128] <= (column < entries_q) ? entry_i[{w_row_q[1:0], column[1:0]}] :
              '0;
          w_strb_q[16*half+:16] <= (column < entries_q) ? '1 : '0;
        end
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // Write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      wr_err_o  <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      wr_err_o  <= b_done && b_resp_i[1];
    end
  end

  // Responses of one ID come in address order, so a FIFO gives the address of each response
  tme_fifo #(
      .T    (burst_addr_t),
      .Depth(32'(MaxOutstanding))
  ) u_resp_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_done),
      .in_ready_o (resp_addr_ready),
      .in_data_i  (aw_addr_q[AxiAddrBits-1:RowBytesLog]),
      .out_valid_o(resp_addr_valid),
      .out_ready_i(b_done),
      .out_data_o (resp_addr),
      .count_o    (resp_addr_count)
  );

  // SLVERR and DECERR both have bit 1 set. The report goes out with the error pulse, a cycle after
  // the response, as the read engine's reports do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_err_report_o <= '0;
    end else if (b_done) begin
      wr_err_report_o.stream <= ErrFieldOut;
      wr_err_report_o.resp   <= b_resp_i;
      wr_err_report_o.addr   <= {resp_addr, RowBytesLog'(0)};
    end
  end

  logic unused_count;
  assign unused_count = ^{resp_addr_count, resp_addr_valid};

  assign aw_valid_o = aw_valid_q;
  assign w_valid_o = w_valid_q;
  assign w_data_o = w_data_q;
  assign w_strb_o = w_strb_q;
  assign w_last_o = w_last_q;
  assign b_ready_o = b_ready_q;
  assign b_done_o = b_done;
  assign outstanding_o = outstanding_q;
  assign idle_o = !aw_valid_q && (aw_rows_q == rows_q) && (w_row_q == aw_rows_q) && !w_valid_q;

  // Assertions
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("tme_out_field: AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      {w_data_o, w_strb_o, w_last_o}
  ))
  else $error("tme_out_field: W dropped or changed before WREADY");

  a_row_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o |-> aw_o.addr[5:0] == '0 && (32'(aw_o.len) + 1) * StrbBits <= 64)
  else $error("tme_out_field: burst leaves its 64-byte row");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done |-> outstanding_q != '0)
  else $error("tme_out_field: write response with no burst outstanding");

  a_addr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_done |-> resp_addr_ready)
  else $error("tme_out_field: no room for a burst address");

  a_addr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(resp_addr_count) == 32'(outstanding_q))
  else $error("tme_out_field: burst addresses differ from the bursts outstanding");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o && !stop_i)
  else $error("tme_out_field: start while busy");

endmodule
