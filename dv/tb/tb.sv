// Top-level testbench of the block

module tb;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tests_pkg::*;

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

  logic clk = 1'b0;
  logic rst_n;
  logic block_rst_n;
  logic dut_rst_n;
  logic irq;

  always #HalfPeriod clk = ~clk;

  // Reset falls before the first clock edge, so that flops started from random values see it.
  // After that the tests set bench.rst_n, which is applied at the next rising edge.
  initial begin
    rst_n = 1'b1;
    block_rst_n = 1'b1;
    #1 rst_n = 1'b0;
    forever begin
      @(posedge clk);
      bench.cycle++;
      bench.irq = irq;
      bench.ports = port_sample();
      rst_n <= bench.rst_n;
      block_rst_n <= bench.block_rst_n;
      ->bench.tick;
    end
  end

  // The block can also be reset alone, with memory and sink running on
  assign dut_rst_n = rst_n && block_rst_n;

  // Block under test and its surroundings
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  rec_req_t rec_req;
  rec_rsp_t rec_rsp;

`ifdef TME_BUILD_TILE
  tme_top_tile dut (
      .clk_i(clk),
      .rst_ni(dut_rst_n),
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
      .rst_ni(dut_rst_n),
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
      .rst_ni(dut_rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp),
      .irq_o(irq)
  );
`endif

  tme_tb_apb apb (
      .clk_i(clk),
      .rst_ni(dut_rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  tme_tb_dram #(
      .DataBits (TbCfg.AxiDataBits),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dram (
      .clk_i(clk),
      .rst_ni(rst_n),
      .master_rst_ni(dut_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  tme_tb_sink sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rec_req_i(rec_req),
      .rec_rsp_o(rec_rsp)
  );

  tme_tb_cover #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) cover_points (
      .clk_i(clk),
      .rst_ni(dut_rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .rec_req_i(rec_req),
      .rec_rsp_i(rec_rsp)
  );

  // Sampled in the active region of the edge, before any flop or bus model updates
  function automatic tme_port_sample_t port_sample();
    tme_port_sample_t s;
    s.rst_n    = dut_rst_n;
    s.irq      = irq;
    s.psel     = apb_req.psel;
    s.penable  = apb_req.penable;
    s.pwrite   = apb_req.pwrite;
    s.pready   = apb_rsp.pready;
    s.pslverr  = apb_rsp.pslverr;
    s.paddr    = 32'(apb_req.paddr);
    s.pwdata   = apb_req.pwdata;
    s.prdata   = apb_rsp.prdata;
    s.ar_valid = axi_req.ar_valid;
    s.ar_ready = axi_rsp.ar_ready;
    s.ar_addr  = axi_req.ar.addr;
    s.r_valid  = axi_rsp.r_valid;
    s.r_ready  = axi_req.r_ready;
    s.r_last   = axi_rsp.r.last;
    s.aw_valid = axi_req.aw_valid;
    s.aw_ready = axi_rsp.aw_ready;
    s.aw_addr  = axi_req.aw.addr;
    s.aw_len   = axi_req.aw.len;
    s.w_valid  = axi_req.w_valid;
    s.w_ready  = axi_rsp.w_ready;
    s.b_valid  = axi_rsp.b_valid;
    s.b_ready  = axi_req.b_ready;
    s.b_resp   = axi_rsp.b.resp;
    s.t_valid  = rec_req.tvalid;
    s.t_ready  = rec_rsp.tready;
    s.t_last   = rec_req.tlast;
    s.t_tag    = rec_req.tdata[31:16];
    return s;
  endfunction

  always @(posedge clk) begin
    if (!dut_rst_n && irq) $error("irq_o high in reset");
  end

  // Test selection
  initial begin
    tme_tests tests;
    string name;
    tests = new();
    if (!$value$plusargs("test=%s", name)) name = "top_basic_sizes";
    tests.run(name);
  end

endmodule
