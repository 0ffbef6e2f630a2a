// Testbench files with slang findings not fixed in this release: every warning in them is
// suppressed. The files and their findings are listed in lint/README.rst ("Open findings");
// a file leaves this list once it is clean.
--suppress-warnings dv/agents/dnb_axi_master.svh
--suppress-warnings dv/agents/dnb_axi_memory.svh
--suppress-warnings dv/agents/dnb_axi_txn.svh
--suppress-warnings dv/agents/dnb_axis_sink.svh
--suppress-warnings dv/agents/dnb_axis_source.svh
--suppress-warnings dv/agents/dnb_axis_txn.svh
--suppress-warnings dv/coverage/dnb_cov_collector.svh
--suppress-warnings dv/env/dnb_traffic_test_base.svh
--suppress-warnings dv/model/dnb_ref_model.svh
--suppress-warnings dv/scoreboard/dnb_scoreboard.svh
--suppress-warnings dv/tests/crc/crc_random/dnb_crc_harness.sv
--suppress-warnings dv/tests/crc/crc_random/dnb_crc_ref_pkg.sv
--suppress-warnings dv/tests/ltsm/common/dnb_ltsm_checker.svh
--suppress-warnings dv/tests/ltsm/common/dnb_ltsm_partner.svh
--suppress-warnings dv/tests/ltsm/common/dnb_ltsm_phy_model.svh
--suppress-warnings dv/tests/ltsm/common/dnb_ltsm_ref.svh
--suppress-warnings dv/tests/ltsm/common/dnb_ltsm_scn.svh
--suppress-warnings dv/tests/packer/pack_unpack_random/dnb_tb_pack_unpack.sv
--suppress-warnings dv/tests/regs/common/dnb_regs_apb_test.svh
--suppress-warnings dv/tests/regs/common/dnb_regs_harness.sv
--suppress-warnings dv/tests/regs/common/dnb_regs_model.svh
--suppress-warnings dv/tests/regs/common/dnb_regs_unit_agent.svh
--suppress-warnings dv/tests/retry/common/dnb_retry_channel.svh
--suppress-warnings dv/tests/retry/common/dnb_retry_checker.svh
--suppress-warnings dv/tests/retry/common/dnb_retry_crc.svh
--suppress-warnings dv/tests/retry/common/dnb_retry_env.svh
--suppress-warnings dv/tests/retry/common/dnb_retry_f256.svh
--suppress-warnings dv/tests/retry/f256_lossy/tb_retry_f256_lossy.sv
--suppress-warnings dv/tests/retry/f68_tx_zero_word/tb_f68_tx_zero_word.sv
--suppress-warnings rtl/pkg/dnb_rdi_if.sv
