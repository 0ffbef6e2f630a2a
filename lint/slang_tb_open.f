// Testbench files with slang findings not fixed in this release: every warning in them is
// suppressed. The files and their findings are listed in lint/README.rst ("Open findings");
// a file leaves this list once it is clean.
--suppress-warnings dv/assertions/dnb_adapter_sva.sv
--suppress-warnings dv/assertions/dnb_adapter_sva_inject.sv
--suppress-warnings dv/assertions/dnb_adapter_sva_pkg.sv
--suppress-warnings dv/assertions/dnb_lsm_pm_sva.sv
--suppress-warnings dv/assertions/dnb_regs_sva.sv
--suppress-warnings dv/assertions/dnb_rx_bridge_sva.sv
--suppress-warnings dv/assertions/dnb_tx_bridge_sva.sv
--suppress-warnings dv/tests/top/aclk_reset_traffic/dnb_aclk_reset_traffic_test.svh
--suppress-warnings dv/tests/top/err_cost_f256/dnb_err_cost_f256_test.svh
--suppress-warnings dv/tests/top/err_id_drop_f68/dnb_err_id_drop_f68_test.svh
--suppress-warnings dv/tests/top/err_linkerror_f68/dnb_err_linkerror_f68_test.svh
--suppress-warnings dv/tests/top/err_random_f256/dnb_err_random_f256_test.svh
--suppress-warnings dv/tests/top/err_random_f68/dnb_err_random_f68_test.svh
--suppress-warnings dv/tests/top/f68_wr_rfctl/dnb_f68_wr_rfctl_test.svh
--suppress-warnings dv/tests/top/linkdrop_wr/dnb_linkdrop_wr_test.svh
--suppress-warnings dv/tests/top/mixed_both/dnb_mixed_both_test.svh
--suppress-warnings dv/tests/top/mixed_width/dnb_mixed_width_test.svh
--suppress-warnings dv/tests/top/perf_stream/dnb_perf_stream_test.svh
--suppress-warnings dv/tests/top/rd_random_both/dnb_rd_random_both_test.svh
--suppress-warnings dv/tests/top/retrain_traffic/dnb_retrain_traffic_test.svh
--suppress-warnings dv/tests/top/strm_tdest/dnb_strm_tdest_test.svh
--suppress-warnings dv/tests/top/wr_4k_throughput/dnb_wr_4k_throughput_test.svh
--suppress-warnings dv/tests/top/wr_random_both/dnb_wr_random_both_test.svh
