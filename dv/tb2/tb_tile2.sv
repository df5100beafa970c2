// Testbench of tme_tile2: one APB requester, a memory model and a record sink per engine

module tb_tile2;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb2_env_pkg::*;
  import tme_tb2_tests_pkg::*;

  localparam int unsigned HalfPeriod = 5;

  logic clk = 1'b0;
  logic rst_n;
  logic irq;

  always #HalfPeriod clk = ~clk;

  // Reset falls before the first clock edge, so that flops started from random values see it.
  // After that the tests set bench.rst_n, which is applied at the next rising edge.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    forever begin
      @(posedge clk);
      bench.cycle++;
      bench.irq = irq;
      for (int e = 0; e < Engines; e++) bench2.ports[e] = port_sample(e);
      rst_n <= bench.rst_n;
      ->bench.tick;
    end
  end

  // Block under test
  apb_tile2_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi256_req_t [Engines-1:0] axi_req;
  axi256_rsp_t [Engines-1:0] axi_rsp;
  rec_req_t [Engines-1:0] rec_req;
  rec_rsp_t [Engines-1:0] rec_rsp;

  tme_tile2 #(
      .apb_req_t(apb_tile2_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .rec_req_o(rec_req),
      .rec_rsp_i(rec_rsp),
      .irq_o    (irq)
  );

  tme_tb_apb #(
      .apb_req_t(apb_tile2_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // Each engine has its own memory model and sink over the one memory image
  for (genvar e = 0; e < Engines; e++) begin : g_engine
    tme_tb_dram #(
        .DataBits (TbCfg.AxiDataBits),
        .axi_req_t(axi256_req_t),
        .axi_rsp_t(axi256_rsp_t)
    ) dram (
        .clk_i(clk),
        .rst_ni(rst_n),
        .master_rst_ni(rst_n),
        .axi_req_i(axi_req[e]),
        .axi_rsp_o(axi_rsp[e])
    );

    tme_tb_sink sink (
        .clk_i(clk),
        .rst_ni(rst_n),
        .rec_req_i(rec_req[e]),
        .rec_rsp_o(rec_rsp[e])
    );

    initial begin
      dram.state = bench2.dram[e];
      sink.state = bench2.sink[e];
    end
  end

  // Engine e's bus ports with the shared APB and irq_o, sampled in the active region of the edge
  function automatic tme_port_sample_t port_sample(int e);
    tme_port_sample_t s;
    s.rst_n    = rst_n;
    s.irq      = irq;
    s.psel     = apb_req.psel;
    s.penable  = apb_req.penable;
    s.pwrite   = apb_req.pwrite;
    s.pready   = apb_rsp.pready;
    s.pslverr  = apb_rsp.pslverr;
    s.paddr    = 32'(apb_req.paddr);
    s.pwdata   = apb_req.pwdata;
    s.prdata   = apb_rsp.prdata;
    s.ar_valid = axi_req[e].ar_valid;
    s.ar_ready = axi_rsp[e].ar_ready;
    s.ar_addr  = axi_req[e].ar.addr;
    s.r_valid  = axi_rsp[e].r_valid;
    s.r_ready  = axi_req[e].r_ready;
    s.r_last   = axi_rsp[e].r.last;
    s.aw_valid = axi_req[e].aw_valid;
    s.aw_ready = axi_rsp[e].aw_ready;
    s.aw_addr  = axi_req[e].aw.addr;
    s.aw_len   = axi_req[e].aw.len;
    s.w_valid  = axi_req[e].w_valid;
    s.w_ready  = axi_rsp[e].w_ready;
    s.b_valid  = axi_rsp[e].b_valid;
    s.b_ready  = axi_req[e].b_ready;
    s.b_resp   = axi_rsp[e].b.resp;
    s.t_valid  = rec_req[e].tvalid;
    s.t_ready  = rec_rsp[e].tready;
    s.t_last   = rec_req[e].tlast;
    s.t_tag    = rec_req[e].tdata[31:16];
    return s;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && irq) $error("irq_o high in reset");
  end

  // Test selection
  initial begin
    tme_tile2_tests tests;
    string name;
    tests = new();
    if (!$value$plusargs("test=%s", name)) name = "tile2_split";
    tests.run(name);
  end

endmodule
