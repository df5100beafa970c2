// Top-level testbench of the block

module tb;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;

`ifdef TME_BUILD_LARGE
  typedef axi256_req_t axi_req_t;
  typedef axi256_rsp_t axi_rsp_t;
`else
  typedef axi128_req_t axi_req_t;
  typedef axi128_rsp_t axi_rsp_t;
`endif

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned MemBytes = 32 * 1024 * 1024;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;

  always #HalfPeriod clk = ~clk;

  // Reset falls before the first clock edge, so that flops started from random values see it
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Block under test and its surroundings
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  rec_req_t rec_req;
  rec_rsp_t rec_rsp;
  logic irq;

`ifdef TME_BUILD_LARGE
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

  tme_tb_apb apb (
      .clk_i(clk),
      .rst_ni(rst_n),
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
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  tme_tb_sink sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rec_req_i(rec_req),
      .rec_rsp_o(rec_rsp)
  );

  always @(posedge clk) begin
    if (!rst_n && irq) $error("irq_o high in reset");
  end

  `include "tme_tb_env.svh"
  `include "tme_tests_basic.svh"
  `include "tme_tests_errors.svh"
  `include "tme_tests_control.svh"
  `include "tme_tests_measure.svh"

  // Test selection
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "top_basic_sizes";
    env_start(name);
    case (name)
      "top_basic_sizes": test_basic_sizes();
      "top_bottom_row_outside": test_bottom_row_outside();
      "top_width_not_multiple": test_width_not_multiple();
      "top_small_pictures": test_small_pictures();
      "top_narrow_backpressure": test_narrow_backpressure();
      "top_flat_content": test_flat_content();
      "top_testsrc_content": test_testsrc_content();
      "top_noise_content": test_noise_content();
      "top_random_jobs": test_random_jobs();
      "top_read_error_window": test_read_error_window();
      "top_read_error_late": test_read_error_late();
      "top_read_error_source": test_read_error_source();
      "top_write_error": test_write_error();
      "top_field_guard_2160": test_field_guard(2160);
      "top_field_guard_720": test_field_guard(720);
      "top_axi_4k_rows": test_axi_4k_rows();
      "top_range_edge_predictors": test_range_edge_predictors();
      "top_temporal_two_frames": test_temporal_two_frames();
      "top_reset_mid_traffic": test_reset_mid_traffic();
      "top_apb_first_cycle": test_apb_first_cycle();
      "top_stream_backpressure": test_stream_backpressure();
      "top_queue_full": test_queue_full();
      "top_table_write_busy": test_table_write_busy();
      "top_reject_reasons": test_reject_reasons();
      "top_abort": test_abort();
      "top_budget_overrun": test_budget_overrun();
      "top_registers": test_registers();
      "top_slow_memory_edge": test_slow_memory_edge();
      "top_measure_throughput": test_measure_throughput();
      "top_measure_reference_reads": test_measure_reference_reads();
      "top_measure_accuracy": test_measure_accuracy();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    env_finish();
  end

endmodule
