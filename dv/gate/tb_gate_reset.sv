// Reset of a synthesized netlist started from unknown register and memory contents

module tb_gate_reset;
  import tme_pkg::*;

`ifdef TME_BUILD_LARGE
  typedef axi256_req_t axi_req_t;
  typedef axi256_rsp_t axi_rsp_t;
`elsif TME_BUILD_TILE
  typedef axi256_req_t axi_req_t;
  typedef axi256_rsp_t axi_rsp_t;
`else
  typedef axi128_req_t axi_req_t;
  typedef axi128_rsp_t axi_rsp_t;
`endif

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 200;
  localparam logic [ApbAddrBits-1:0] IdAddr = 'h000;
  localparam logic [ApbAddrBits-1:0] UnmappedAddr = 'h038;
  localparam logic [31:0] IdValue = 32'h544D_4530;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic irq;
  apb_req_t apb_req = '0;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp = '0;
  rec_req_t rec_req;
  rec_rsp_t rec_rsp = '0;

  always #HalfPeriod clk = ~clk;

`ifdef TME_BUILD_TILE
  tme_top_tile dut (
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
`elsif TME_BUILD_LARGE
  tme_top_large dut (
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
`else
  tme_top_small dut (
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
`endif

  // Control outputs of the top
  typedef struct packed {
    logic pready;
    logic pslverr;
    logic awvalid;
    logic wvalid;
    logic wlast;
    logic bready;
    logic arvalid;
    logic rready;
    logic tvalid;
    logic tlast;
    logic irq;
  } controls_t;

  controls_t   controls;
  int unsigned failures = 0;
  int unsigned checks = 0;

  assign controls = '{
          pready: apb_rsp.pready,
          pslverr: apb_rsp.pslverr,
          awvalid: axi_req.aw_valid,
          wvalid: axi_req.w_valid,
          wlast: axi_req.w.last,
          bready: axi_req.b_ready,
          arvalid: axi_req.ar_valid,
          rready: axi_req.r_ready,
          tvalid: rec_req.tvalid,
          tlast: rec_req.tlast,
          irq: irq
      };

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  task automatic check_known(string phase);
    checks++;
    if ($isunknown(controls)) fail($sformatf("%s: control outputs not known: %p", phase, controls));
  endtask

  // No port offers or accepts a transfer in reset, and the interrupt is low
  task automatic check_in_reset(string phase);
    check_known(phase);
    if (controls.pready !== 1'b0 || controls.awvalid !== 1'b0 || controls.wvalid !== 1'b0 ||
        controls.bready !== 1'b0 || controls.arvalid !== 1'b0 || controls.rready !== 1'b0 ||
        controls.tvalid !== 1'b0 || controls.irq !== 1'b0) begin
      fail($sformatf("%s: a handshake or the interrupt is not low: %p", phase, controls));
    end
  endtask

  // With no job pushed nothing is offered, and read data and write responses are taken
  task automatic check_idle(string phase);
    check_known(phase);
    if (controls.awvalid !== 1'b0 || controls.wvalid !== 1'b0 || controls.arvalid !== 1'b0 ||
        controls.tvalid !== 1'b0 || controls.irq !== 1'b0) begin
      fail($sformatf("%s: a transfer or interrupt with no job: %p", phase, controls));
    end
    if (controls.rready !== 1'b1 || controls.bready !== 1'b1) begin
      fail($sformatf("%s: RREADY or BREADY low after reset: %p", phase, controls));
    end
  endtask

  // One APB read, with its setup phase on the first cycle after reset when called there
  task automatic apb_read(logic [ApbAddrBits-1:0] address, logic [31:0] expected,
                          logic expected_error);
    apb_req.paddr   = address;
    apb_req.pwrite  = 1'b0;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    @(posedge clk);
    #1 check_idle("APB setup phase");
    @(negedge clk) apb_req.penable = 1'b1;
    #1 check_idle("APB access phase");
    if (apb_rsp.pready !== 1'b1) fail("PREADY low in an access phase");
    if (apb_rsp.pslverr !== expected_error || apb_rsp.prdata !== expected) begin
      fail($sformatf(
           "read of 0x%03h gave 0x%08h, PSLVERR %b, not 0x%08h, PSLVERR %b",
           address,
           apb_rsp.prdata,
           apb_rsp.pslverr,
           expected,
           expected_error
           ));
    end
    @(posedge clk);
    @(negedge clk) apb_req = '0;
  endtask

  // Reset falls before the first clock edge, so every flop sees it from its unknown value. The
  // inputs ask for every transfer meanwhile, which reset must refuse.
  initial begin
    #1 rst_n = 1'b0;
    #1 check_in_reset("reset asserted, before any clock");
    apb_req = '{paddr: IdAddr, psel: 1'b1, penable: 1'b1, default: '0};
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.b_valid = 1'b1;
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.r_valid = 1'b1;
    rec_rsp.tready = 1'b1;
    repeat (ResetCycles) begin
      @(posedge clk);
      #1 check_in_reset("in reset");
    end

    // Inputs idle ahead of the release on a falling edge
    @(negedge clk) begin
      apb_req = '0;
      axi_rsp = '0;
      rec_rsp = '0;
    end
    #1 check_in_reset("in reset, ports idle");
    @(negedge clk) rst_n = 1'b1;
    #1 check_known("release");

    // The first access after reset is served normally
    apb_read(IdAddr, IdValue, 1'b0);
    apb_read(UnmappedAddr, '0, 1'b1);

    repeat (IdleCycles) begin
      @(posedge clk);
      #1 check_idle("after reset");
    end

    if (failures == 0)
      $display("PASS: %0d checks of the control outputs in and after reset", checks);
    $finish;
  end

endmodule
