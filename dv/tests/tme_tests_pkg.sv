// Top-level tests of the block, one task each
package tme_tests_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;
  import tme_tb_check_pkg::*;
  import tme_tb_env_pkg::*;

  class tme_tests extends tme_env;
    `include "tme_tests_basic.svh"
    `include "tme_tests_bi.svh"
    `include "tme_tests_stats.svh"
    `include "tme_tests_errors.svh"
    `include "tme_tests_control.svh"
    `include "tme_tests_measure.svh"
    `include "tme_tests_cover.svh"
    `include "tme_tests_tile_measure.svh"
    `include "tme_tests_tile.svh"
    `include "tme_tests_extremes.svh"
    `include "tme_tests_drain.svh"
    `include "tme_tests_ports.svh"
    `include "tme_tests_timing.svh"
    `include "tme_tests_abort_edges.svh"
    `include "tme_tests_events.svh"

    task run(string name);
      env_start(name);
      case (name)
        "top_abort": test_abort();
        "top_bi_random": test_bi_random();
        "top_bi_read_error": test_bi_read_error();
        "top_bi_backpressure": test_bi_backpressure();
        "top_bi_abort": test_bi_abort();
        "top_register_extras": test_register_extras();
        "top_two_refs": test_two_refs();
        "top_random_wide": test_random_wide();
        "top_abort_then_reset": test_abort_then_reset();
        "top_apb_first_cycle": test_apb_first_cycle();
        "top_axi_4k_rows": test_axi_4k_rows();
        "top_basic_sizes": test_basic_sizes();
        "top_bottom_row_outside": test_bottom_row_outside();
        "top_budget_overrun": test_budget_overrun();
        "top_field_guard_2160": test_field_guard(2160);
        "top_field_guard_720": test_field_guard(720);
        "top_flat_content": test_flat_content();
        "top_measure_accuracy": test_measure_accuracy();
        "top_measure_reference_reads": test_measure_reference_reads();
        "top_measure_throughput": test_measure_throughput();
        "top_measure_latency": test_measure_latency();
        "top_narrow_backpressure": test_narrow_backpressure();
        "top_noise_content": test_noise_content();
        "top_queue_full": test_queue_full();
        "top_random_jobs": test_random_jobs();
        "top_range_edge_predictors": test_range_edge_predictors();
        "top_read_error_late": test_read_error_late();
        "top_read_error_source": test_read_error_source();
        "top_read_error_window": test_read_error_window();
        "top_registers": test_registers();
        "top_reject_reasons": test_reject_reasons();
        "top_reset_mid_traffic": test_reset_mid_traffic();
        "top_slow_memory_edge": test_slow_memory_edge();
        "top_stream_backpressure": test_stream_backpressure();
        "top_table_write_busy": test_table_write_busy();
        "top_temporal_two_frames": test_temporal_two_frames();
        "top_testsrc_content": test_testsrc_content();
        "top_width_not_multiple": test_width_not_multiple();
        "top_write_error": test_write_error();
        "top_cover_abort_stages": test_abort_stages();
        "top_cover_read_errors": test_read_error_streams();
        "top_cover_metric_sad": test_metric_sad();
        "top_tile_throughput": test_tile_throughput();
        "top_tile_latency": test_tile_latency();
        "top_tile_reference_reads": test_tile_reference_reads();
        "top_tile_edges": test_tile_edges();
        "top_tile_one_column": test_tile_one_column();
        "top_tile_predictors": test_tile_predictors();
        "top_tile_rows68": test_tile_rows68();
        "top_tile_wide": test_tile_wide();
        "top_tile_reject": test_tile_reject();
        "top_tile_errors": test_tile_errors();
        "top_tile_ring_wait": test_tile_ring_wait();
        "top_tile_partial_edges": test_tile_partial_edges();
        "top_refine_extremes": test_refine_extremes();
        "top_read_limit": test_read_limit();
        "top_tile_right_edge": test_tile_right_edge();
        "top_drain_bound": test_drain_bound();
        "top_drain_period": test_drain_period();
        "top_abort_job_end": test_abort_job_end();
        "top_abort_ends_apart": test_abort_ends_apart();
        "top_abort_ends_apart_ctus": test_abort_ends_apart_ctus();
        "top_record_irq": test_record_irq();
        "top_reserved_bits": test_reserved_bits();
        "top_spec_timing": test_spec_timing();
        "top_spec_events": test_spec_events();
        default: tb_fail($sformatf("unknown test %s", name));
      endcase
      env_finish();
    endtask
  endclass

endpackage
