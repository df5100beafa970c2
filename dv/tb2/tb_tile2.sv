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
