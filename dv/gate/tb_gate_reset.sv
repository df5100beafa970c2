// Reset of a synthesized netlist started from unknown register and memory contents

module tb_gate_reset;
  import tme_pkg::*;

`ifdef TME_BUILD_LARGE
  typedef axi256_req_t axi_req_t;
  typedef axi256_rsp_t axi_rsp_t;
`else
  typedef axi128_req_t axi_req_t;
  typedef axi128_rsp_t axi_rsp_t;
`endif

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic irq;
  apb_req_t apb_req = '0;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp = '0;
  rec_req_t rec_req;
  rec_rsp_t rec_rsp = '0;

  always #HalfPeriod clk = ~clk;

`ifdef TME_BUILD_LARGE
  tme_top_large dut (
`else
  tme_top_small dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp),
      .irq_o(irq)
  );

  // Control outputs
  typedef struct packed {
    logic tvalid;
    logic arvalid;
    logic awvalid;
    logic wvalid;
    logic bready;
    logic rready;
    logic pready;
    logic pslverr;
    logic irq;
  } controls_t;

  controls_t controls;
  int unsigned unknown_cycles = 0;

  assign controls = '{
          tvalid: rec_req.tvalid,
          arvalid: axi_req.ar_valid,
          awvalid: axi_req.aw_valid,
          wvalid: axi_req.w_valid,
          bready: axi_req.b_ready,
          rready: axi_req.r_ready,
          pready: apb_rsp.pready,
          pslverr: apb_rsp.pslverr,
          irq: irq
      };

  task automatic check_controls(string phase);
    if ($isunknown(controls)) begin
      unknown_cycles++;
      $error("%s: control outputs not known: %b", phase, controls);
    end
  endtask

  // Reset is asserted from time zero, with the ports idle, and released on a falling edge
  initial begin
    repeat (ResetCycles) @(posedge clk);
    #1 check_controls("in reset");
    @(negedge clk) rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(posedge clk);
      #1 check_controls("after reset");
    end
    if (unknown_cycles == 0) $display("PASS: every control output known in and after reset");
    $finish;
  end

endmodule
