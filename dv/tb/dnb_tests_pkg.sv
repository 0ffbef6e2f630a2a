// dnb_tests_pkg: the test registry of the two-die testbench. Every top-level test class is
// included here, and create() maps the name given with +TEST=<name> (the test's folder name) to a
// new object of its class. Adding a test: include its class file in the list below and add one
// line to the case statement (chapter "Test plan", section "Top-level environment", "Adding a
// top-level test").
package dnb_tests_pkg;

  import dnb_tb_pkg::*;
  import dnb_env_pkg::*;
  import dnb_axi_agent_pkg::*;
  import dnb_ref_model_pkg::*;
  import dnb_scoreboard_pkg::*;
  import dnb_cov_pkg::*;

  // >>> Test classes, one include each (paths from the repository root)
  `include "dv/tests/top/bringup_bbdfe/dnb_bringup_bbdfe_test.svh"
  `include "dv/tests/top/bringup_rfctl/dnb_bringup_rfctl_test.svh"
  `include "dv/tests/top/wr_random_both/dnb_wr_random_both_test.svh"
  `include "dv/tests/top/wr_4k_throughput/dnb_wr_4k_throughput_test.svh"
  `include "dv/tests/top/rd_random_both/dnb_rd_random_both_test.svh"
  `include "dv/tests/top/rd_random_both_rfctl/dnb_rd_random_both_rfctl_test.svh"
  `include "dv/tests/top/mixed_both/dnb_mixed_both_test.svh"
  `include "dv/tests/top/mixed_both_rfctl/dnb_mixed_both_rfctl_test.svh"
  `include "dv/tests/top/strm_tdest/dnb_strm_tdest_test.svh"
  `include "dv/tests/top/strm_tdest_rfctl/dnb_strm_tdest_rfctl_test.svh"
  `include "dv/tests/top/linkdrop_wr/dnb_linkdrop_wr_test.svh"
  `include "dv/tests/top/linkdrop_wr_rfctl/dnb_linkdrop_wr_rfctl_test.svh"
  `include "dv/tests/top/linkdrop_rd/dnb_linkdrop_rd_test.svh"
  `include "dv/tests/top/linkdrop_rd_rfctl/dnb_linkdrop_rd_rfctl_test.svh"
  `include "dv/tests/top/retrain_traffic/dnb_retrain_traffic_test.svh"
  `include "dv/tests/top/retrain_traffic_rfctl/dnb_retrain_traffic_rfctl_test.svh"
  `include "dv/tests/top/aclk_reset_traffic/dnb_aclk_reset_traffic_test.svh"
  `include "dv/tests/top/aclk_reset_traffic_rfctl/dnb_aclk_reset_traffic_rfctl_test.svh"
  `include "dv/tests/top/perf_stream/dnb_perf_stream_test.svh"
  `include "dv/tests/top/mixed_width/dnb_mixed_width_test.svh"
  `include "dv/tests/top/f68_wr_rfctl/dnb_f68_wr_rfctl_test.svh"
  `include "dv/tests/top/raw_wr_rfctl/dnb_raw_wr_rfctl_test.svh"
  `include "dv/tests/top/f68_wr_bbdfe/dnb_f68_wr_bbdfe_test.svh"
  `include "dv/tests/top/err_random_f68/dnb_err_random_f68_test.svh"
  `include "dv/tests/top/err_random_f256/dnb_err_random_f256_test.svh"
  `include "dv/tests/top/err_cost_f256/dnb_err_cost_f256_test.svh"
  `include "dv/tests/top/err_directed_f68/dnb_err_directed_f68_test.svh"
  `include "dv/tests/top/err_final_ack_f68/dnb_err_final_ack_f68_test.svh"
  `include "dv/tests/top/err_escalate_f68/dnb_err_escalate_f68_test.svh"
  `include "dv/tests/top/err_directed_f256/dnb_err_directed_f256_test.svh"
  `include "dv/tests/top/err_ack_f68/dnb_err_ack_f68_test.svh"
  `include "dv/tests/top/err_ack_f256/dnb_err_ack_f256_test.svh"
  `include "dv/tests/top/err_linkerror_f68/dnb_err_linkerror_f68_test.svh"
  `include "dv/tests/top/err_linkerror_f256/dnb_err_linkerror_f256_test.svh"
  `include "dv/tests/top/err_id_drop_f68/dnb_err_id_drop_f68_test.svh"
  `include "dv/tests/top/err_saturated_m2x16/dnb_err_saturated_m2x16_test.svh"
  `include "dv/sw/dnb_sw_host.svh"
  `include "dv/tests/top/regs_common/dnb_regs_top_test_base.svh"
  `include "dv/tests/top/pm_l1/dnb_pm_l1_test.svh"
  `include "dv/tests/top/pm_l2/dnb_pm_l2_test.svh"
  `include "dv/tests/top/pm_unacked/dnb_pm_unacked_test.svh"
  `include "dv/tests/top/pm_timeout/dnb_pm_timeout_test.svh"
  `include "dv/tests/top/axi_rule_rfctl/dnb_axi_rule_rfctl_test.svh"
  `include "dv/tests/top/ferr_rule_burst_rfctl/dnb_ferr_rule_burst_rfctl_test.svh"
  `include "dv/tests/top/rra_mailbox/dnb_rra_mailbox_test.svh"
  `include "dv/tests/top/regs_top/dnb_regs_top_test.svh"
  `include "dv/tests/top/regs_loopback/dnb_regs_loopback_test.svh"
  `include "dv/tests/top/loopback_nolock_rfctl/dnb_loopback_nolock_rfctl_test.svh"
  `include "dv/tests/top/regs_sw/dnb_regs_sw_test.svh"
  `include "dv/tests/top/regs_reset/dnb_regs_reset_test.svh"
  `include "dv/tests/top/train_common/dnb_train_test_base.svh"
  `include "dv/tests/top/train_repair_stuck_rfctl/dnb_train_repair_stuck_rfctl_test.svh"
  `include "dv/tests/top/train_repair_noisy_rfctl/dnb_train_repair_noisy_rfctl_test.svh"
  `include "dv/tests/top/train_lane_ber_rfctl/dnb_train_lane_ber_rfctl_test.svh"
  `include "dv/tests/top/train_repair_spares_rfctl/dnb_train_repair_spares_rfctl_test.svh"
  `include "dv/tests/top/train_repair_half_rfctl/dnb_train_repair_half_rfctl_test.svh"
  `include "dv/tests/top/train_repair_over_rfctl/dnb_train_repair_over_rfctl_test.svh"
  `include "dv/tests/top/train_track_lane_rfctl/dnb_train_track_lane_rfctl_test.svh"
  `include "dv/tests/top/train_clock_lane_rfctl/dnb_train_clock_lane_rfctl_test.svh"
  `include "dv/tests/top/train_valid_lane_rfctl/dnb_train_valid_lane_rfctl_test.svh"
  `include "dv/tests/top/train_reversal_rfctl/dnb_train_reversal_rfctl_test.svh"
  `include "dv/tests/top/train_reversal_repair_rfctl/dnb_train_reversal_repair_rfctl_test.svh"
  `include "dv/tests/top/train_crossed_rfctl/dnb_train_crossed_rfctl_test.svh"
  `include "dv/tests/top/train_retrain_repair_rfctl/dnb_train_retrain_repair_rfctl_test.svh"
  `include "dv/tests/top/train_pll_slow_rfctl/dnb_train_pll_slow_rfctl_test.svh"
  `include "dv/tests/top/train_pll_fail_rfctl/dnb_train_pll_fail_rfctl_test.svh"
  `include "dv/tests/top/train_pll_timeout_rfctl/dnb_train_pll_timeout_rfctl_test.svh"
  `include "dv/tests/top/train_speed_degrade_rfctl/dnb_train_speed_degrade_rfctl_test.svh"
  `include "dv/tests/top/train_speed_degrade_bbdfe/dnb_train_speed_degrade_bbdfe_test.svh"
  `include "dv/tests/top/train_repair_bbdfe/dnb_train_repair_bbdfe_test.svh"
  `include "dv/tests/top/train_repair_half_bbdfe/dnb_train_repair_half_bbdfe_test.svh"
  `include "dv/tests/top/train_reversal_bbdfe/dnb_train_reversal_bbdfe_test.svh"
  `include "dv/tests/top/train_eq_presets_rfctl/dnb_train_eq_presets_rfctl_test.svh"
  `include "dv/tests/top/train_sb_delay_rfctl/dnb_train_sb_delay_rfctl_test.svh"
  `include "dv/tests/top/train_late_reset_rfctl/dnb_train_late_reset_rfctl_test.svh"
  `include "dv/tests/top/train_mixed/dnb_train_mixed_test.svh"
  `include "dv/tests/top/train_sb_stale_rfctl/dnb_train_sb_stale_rfctl_test.svh"
  `include "dv/tests/top/train_cmd_retrain_rfctl/dnb_train_cmd_retrain_rfctl_test.svh"
  `include "dv/tests/top/train_half_degrade_rfctl/dnb_train_half_degrade_rfctl_test.svh"
  `include "dv/tests/top/train_half_repair_rfctl/dnb_train_half_repair_rfctl_test.svh"
  `include "dv/tests/top/train_mixed_repair/dnb_train_mixed_repair_test.svh"
  `include "dv/tests/top/train_mixed_degrade/dnb_train_mixed_degrade_test.svh"
  `include "dv/tests/top/train_retrain_repair_bbdfe/dnb_train_retrain_repair_bbdfe_test.svh"
  `include "dv/tests/top/pm_late_rsp/dnb_pm_late_rsp_test.svh"
  `include "dv/tests/top/range_common/dnb_bringup_cfg_test.svh"
  `include "dv/tests/top/range_common/dnb_train_retrain_lane_cfg_test.svh"
  `include "dv/tests/top/train_repair_m4x16/dnb_train_repair_m4x16_test.svh"
  `include "dv/tests/top/train_skew_m4x16/dnb_train_skew_m4x16_test.svh"
  `include "dv/tests/top/train_reversal_m4x16/dnb_train_reversal_m4x16_test.svh"
  `include "dv/tests/top/train_degrade_m2x16/dnb_train_degrade_m2x16_test.svh"
  `include "dv/tests/top/train_sb_delay_retrain_rfctl/dnb_train_sb_delay_retrain_rfctl_test.svh"
  `include "dv/tests/top/train_sb_delay_retrain_bbdfe/dnb_train_sb_delay_retrain_bbdfe_test.svh"
  `include "dv/tests/top/pm_abort/dnb_pm_abort_test.svh"
  `include "dv/tests/top/case_common/dnb_case_test_base.svh"
  `include "dv/tests/top/pm_mixed/dnb_pm_mixed_test.svh"
  `include "dv/tests/top/pm_l2_param/dnb_pm_l2_param_test.svh"
  `include "dv/tests/top/pm_drain_timeout/dnb_pm_drain_timeout_test.svh"
  `include "dv/tests/top/pm_wake_timeout/dnb_pm_wake_timeout_test.svh"
  `include "dv/tests/top/retrain_align_loss/dnb_retrain_align_loss_test.svh"
  `include "dv/tests/top/f68_zero_word/dnb_f68_zero_word_test.svh"
  `include "dv/tests/top/sb_corrupt/dnb_sb_corrupt_test.svh"
  `include "dv/tests/top/die_reset/dnb_die_reset_test.svh"
  `include "dv/tests/top/pm_lost_ack/dnb_pm_lost_ack_test.svh"
  `include "dv/tests/top/lost_rsp_common/dnb_lost_rsp_test_base.svh"
  `include "dv/tests/top/train_lost_rsp_rfctl/dnb_train_lost_rsp_rfctl_test.svh"
  `include "dv/tests/top/train_lost_rsp_retrain_rfctl/dnb_train_lost_rsp_retrain_rfctl_test.svh"
  `include "dv/tests/top/pm_lost_rsp/dnb_pm_lost_rsp_test.svh"
  `include "dv/tests/top/train_lost_rsp_bbdfe/dnb_train_lost_rsp_bbdfe_test.svh"
  `include "dv/tests/top/wconv_wr_rd/dnb_wconv_wr_rd_test.svh"
  `include "dv/tests/top/wconv_stream/dnb_wconv_stream_test.svh"
  `include "dv/tests/top/wconv_linkdrop/dnb_wconv_linkdrop_test.svh"
  `include "dv/tests/top/wconv_perf/dnb_wconv_perf_test.svh"
  `include "dv/tests/top/wconv_perf_rfctl/dnb_wconv_perf_rfctl_test.svh"
  `include "dv/tests/top/err_nop_idle_f68/dnb_err_nop_idle_f68_test.svh"
  `include "dv/tests/top/err_nop_idle_f256/dnb_err_nop_idle_f256_test.svh"
  // Margin sweeps and link health
  `include "dv/tests/top/margin_active_rfctl/dnb_margin_active_test.svh"
  `include "dv/tests/top/link_health_rfctl/dnb_link_health_rfctl_test.svh"
  `include "dv/tests/top/sw_margin/dnb_sw_margin_test.svh"
  `include "dv/tests/top/fec_bringup_bbdfe/dnb_fec_bringup_bbdfe_test.svh"
  `include "dv/tests/top/fec_errors_bbdfe/dnb_fec_errors_bbdfe_test.svh"
  `include "dv/tests/top/fec_wr_4k_bbdfe/dnb_fec_wr_4k_bbdfe_test.svh"
  `include "dv/tests/top/fec_perf_stream_bbdfe/dnb_fec_perf_stream_bbdfe_test.svh"
  `include "dv/tests/top/failover_bbdfe/dnb_failover_bbdfe_test.svh"
  `include "dv/tests/top/failover_train_bbdfe/dnb_failover_train_bbdfe_test.svh"
  `include "dv/tests/top/failover_m4x16/dnb_failover_m4x16_test.svh"
  `include "dv/tests/top/perf_failover_bbdfe/dnb_perf_failover_bbdfe_test.svh"
  // Sideband queue overflow, stale messages through retrains, lost PM answers
  `include "dv/tests/top/sb_overflow/dnb_sb_overflow_test.svh"
  `include "dv/tests/top/train_sb_stale_retrain_rfctl/dnb_train_sb_stale_retrain_rfctl_test.svh"
  `include "dv/tests/top/pm_lost_ack_all/dnb_pm_lost_ack_all_test.svh"
  `include "dv/tests/top/pm_lost_nak/dnb_pm_lost_nak_test.svh"
  // <<< end of test classes

  // A new test object for the name, or null for an unknown name.
  function automatic dnb_test_base create(string name);
    dnb_test_base test;
    case (name)
      "bringup_bbdfe": begin
        dnb_bringup_bbdfe_test t = new();
        test = t;
      end
      "bringup_rfctl": begin
        dnb_bringup_rfctl_test t = new();
        test = t;
      end
      "wr_random_both": begin
        dnb_wr_random_both_test t = new();
        test = t;
      end
      "wr_4k_throughput": begin
        dnb_wr_4k_throughput_test t = new();
        test = t;
      end
      "rd_random_both": begin
        dnb_rd_random_both_test t = new();
        test = t;
      end
      "rd_random_both_rfctl": begin
        dnb_rd_random_both_rfctl_test t = new();
        test = t;
      end
      "mixed_both": begin
        dnb_mixed_both_test t = new();
        test = t;
      end
      "mixed_both_rfctl": begin
        dnb_mixed_both_rfctl_test t = new();
        test = t;
      end
      "strm_tdest": begin
        dnb_strm_tdest_test t = new();
        test = t;
      end
      "strm_tdest_rfctl": begin
        dnb_strm_tdest_rfctl_test t = new();
        test = t;
      end
      "linkdrop_wr": begin
        dnb_linkdrop_wr_test t = new();
        test = t;
      end
      "linkdrop_wr_rfctl": begin
        dnb_linkdrop_wr_rfctl_test t = new();
        test = t;
      end
      "linkdrop_rd": begin
        dnb_linkdrop_rd_test t = new();
        test = t;
      end
      "linkdrop_rd_rfctl": begin
        dnb_linkdrop_rd_rfctl_test t = new();
        test = t;
      end
      "retrain_traffic": begin
        dnb_retrain_traffic_test t = new();
        test = t;
      end
      "retrain_traffic_rfctl": begin
        dnb_retrain_traffic_rfctl_test t = new();
        test = t;
      end
      "aclk_reset_traffic": begin
        dnb_aclk_reset_traffic_test t = new();
        test = t;
      end
      "aclk_reset_traffic_rfctl": begin
        dnb_aclk_reset_traffic_rfctl_test t = new();
        test = t;
      end
      "perf_stream": begin
        dnb_perf_stream_test t = new();
        test = t;
      end
      "mixed_width": begin
        dnb_mixed_width_test t = new();
        test = t;
      end
      "f68_wr_rfctl": begin
        dnb_f68_wr_rfctl_test t = new();
        test = t;
      end
      "raw_wr_rfctl": begin
        dnb_raw_wr_rfctl_test t = new();
        test = t;
      end
      "f68_wr_bbdfe": begin
        dnb_f68_wr_bbdfe_test t = new();
        test = t;
      end
      "err_random_f68": begin
        dnb_err_random_f68_test t = new();
        test = t;
      end
      "err_random_f256": begin
        dnb_err_random_f256_test t = new();
        test = t;
      end
      "err_cost_f256": begin
        dnb_err_cost_f256_test t = new();
        test = t;
      end
      "err_directed_f68": begin
        dnb_err_directed_f68_test t = new();
        test = t;
      end
      "err_final_ack_f68": begin
        dnb_err_final_ack_f68_test t = new();
        test = t;
      end
      "err_escalate_f68": begin
        dnb_err_escalate_f68_test t = new();
        test = t;
      end
      "err_directed_f256": begin
        dnb_err_directed_f256_test t = new();
        test = t;
      end
      "err_ack_f68": begin
        dnb_err_ack_f68_test t = new();
        test = t;
      end
      "err_ack_f256": begin
        dnb_err_ack_f256_test t = new();
        test = t;
      end
      "err_linkerror_f68": begin
        dnb_err_linkerror_f68_test t = new();
        test = t;
      end
      "err_linkerror_f256": begin
        dnb_err_linkerror_f256_test t = new();
        test = t;
      end
      "err_id_drop_f68": begin
        dnb_err_id_drop_f68_test t = new();
        test = t;
      end
      "err_saturated_m2x16": begin
        dnb_err_saturated_m2x16_test t = new();
        test = t;
      end
      "pm_l1": begin
        dnb_pm_l1_test t = new();
        test = t;
      end
      "pm_l2": begin
        dnb_pm_l2_test t = new();
        test = t;
      end
      "pm_unacked": begin
        dnb_pm_unacked_test t = new();
        test = t;
      end
      "pm_timeout": begin
        dnb_pm_timeout_test t = new();
        test = t;
      end
      "axi_rule_rfctl": begin
        dnb_axi_rule_rfctl_test t = new();
        test = t;
      end
      "ferr_rule_burst_rfctl": begin
        dnb_ferr_rule_burst_rfctl_test t = new();
        test = t;
      end
      "rra_mailbox": begin
        dnb_rra_mailbox_test t = new();
        test = t;
      end
      "regs_top": begin
        dnb_regs_top_test t = new();
        test = t;
      end
      "regs_loopback": begin
        dnb_regs_loopback_test t = new();
        test = t;
      end
      "loopback_nolock_rfctl": begin
        dnb_loopback_nolock_rfctl_test t = new();
        test = t;
      end
      "regs_sw": begin
        dnb_regs_sw_test t = new();
        test = t;
      end
      "regs_reset": begin
        dnb_regs_reset_test t = new();
        test = t;
      end
      "train_repair_stuck_rfctl": begin
        dnb_train_repair_stuck_rfctl_test t = new();
        test = t;
      end
      "train_repair_noisy_rfctl": begin
        dnb_train_repair_noisy_rfctl_test t = new();
        test = t;
      end
      "train_lane_ber_rfctl": begin
        dnb_train_lane_ber_rfctl_test t = new();
        test = t;
      end
      "train_repair_spares_rfctl": begin
        dnb_train_repair_spares_rfctl_test t = new();
        test = t;
      end
      "train_repair_half_rfctl": begin
        dnb_train_repair_half_rfctl_test t = new();
        test = t;
      end
      "train_repair_over_rfctl": begin
        dnb_train_repair_over_rfctl_test t = new();
        test = t;
      end
      "train_track_lane_rfctl": begin
        dnb_train_track_lane_rfctl_test t = new();
        test = t;
      end
      "train_clock_lane_rfctl": begin
        dnb_train_clock_lane_rfctl_test t = new();
        test = t;
      end
      "train_valid_lane_rfctl": begin
        dnb_train_valid_lane_rfctl_test t = new();
        test = t;
      end
      "train_reversal_rfctl": begin
        dnb_train_reversal_rfctl_test t = new();
        test = t;
      end
      "train_reversal_repair_rfctl": begin
        dnb_train_reversal_repair_rfctl_test t = new();
        test = t;
      end
      "train_crossed_rfctl": begin
        dnb_train_crossed_rfctl_test t = new();
        test = t;
      end
      "train_retrain_repair_rfctl": begin
        dnb_train_retrain_repair_rfctl_test t = new();
        test = t;
      end
      "train_pll_slow_rfctl": begin
        dnb_train_pll_slow_rfctl_test t = new();
        test = t;
      end
      "train_pll_fail_rfctl": begin
        dnb_train_pll_fail_rfctl_test t = new();
        test = t;
      end
      "train_pll_timeout_rfctl": begin
        dnb_train_pll_timeout_rfctl_test t = new();
        test = t;
      end
      "train_speed_degrade_rfctl": begin
        dnb_train_speed_degrade_rfctl_test t = new();
        test = t;
      end
      "train_speed_degrade_bbdfe": begin
        dnb_train_speed_degrade_bbdfe_test t = new();
        test = t;
      end
      "train_repair_bbdfe": begin
        dnb_train_repair_bbdfe_test t = new();
        test = t;
      end
      "train_repair_half_bbdfe": begin
        dnb_train_repair_half_bbdfe_test t = new();
        test = t;
      end
      "train_reversal_bbdfe": begin
        dnb_train_reversal_bbdfe_test t = new();
        test = t;
      end
      "train_eq_presets_rfctl": begin
        dnb_train_eq_presets_rfctl_test t = new();
        test = t;
      end
      "train_sb_delay_rfctl": begin
        dnb_train_sb_delay_rfctl_test t = new();
        test = t;
      end
      "train_late_reset_rfctl": begin
        dnb_train_late_reset_rfctl_test t = new();
        test = t;
      end
      "train_mixed": begin
        dnb_train_mixed_test t = new();
        test = t;
      end
      "train_sb_stale_rfctl": begin
        dnb_train_sb_stale_rfctl_test t = new();
        test = t;
      end
      "train_cmd_retrain_rfctl": begin
        dnb_train_cmd_retrain_rfctl_test t = new();
        test = t;
      end
      "train_half_degrade_rfctl": begin
        dnb_train_half_degrade_rfctl_test t = new();
        test = t;
      end
      "train_half_repair_rfctl": begin
        dnb_train_half_repair_rfctl_test t = new();
        test = t;
      end
      "train_mixed_repair": begin
        dnb_train_mixed_repair_test t = new();
        test = t;
      end
      "train_mixed_degrade": begin
        dnb_train_mixed_degrade_test t = new();
        test = t;
      end
      "train_retrain_repair_bbdfe": begin
        dnb_train_retrain_repair_bbdfe_test t = new();
        test = t;
      end
      "pm_late_rsp": begin
        dnb_pm_late_rsp_test t = new();
        test = t;
      end
      "bringup_cfg": begin
        dnb_bringup_cfg_test t = new();
        test = t;
      end
      "train_retrain_lane_cfg": begin
        dnb_train_retrain_lane_cfg_test t = new();
        test = t;
      end
      "train_repair_m4x16": begin
        dnb_train_repair_m4x16_test t = new();
        test = t;
      end
      "train_skew_m4x16": begin
        dnb_train_skew_m4x16_test t = new();
        test = t;
      end
      "train_reversal_m4x16": begin
        dnb_train_reversal_m4x16_test t = new();
        test = t;
      end
      "train_degrade_m2x16": begin
        dnb_train_degrade_m2x16_test t = new();
        test = t;
      end
      "train_sb_delay_retrain_rfctl": begin
        dnb_train_sb_delay_retrain_rfctl_test t = new();
        test = t;
      end
      "train_sb_delay_retrain_bbdfe": begin
        dnb_train_sb_delay_retrain_bbdfe_test t = new();
        test = t;
      end
      "pm_abort": begin
        dnb_pm_abort_test t = new();
        test = t;
      end
      "pm_mixed": begin
        dnb_pm_mixed_test t = new();
        test = t;
      end
      "pm_l2_param": begin
        dnb_pm_l2_param_test t = new();
        test = t;
      end
      "pm_drain_timeout": begin
        dnb_pm_drain_timeout_test t = new();
        test = t;
      end
      "pm_wake_timeout": begin
        dnb_pm_wake_timeout_test t = new();
        test = t;
      end
      "retrain_align_loss": begin
        dnb_retrain_align_loss_test t = new();
        test = t;
      end
      "f68_zero_word": begin
        dnb_f68_zero_word_test t = new();
        test = t;
      end
      "sb_corrupt": begin
        dnb_sb_corrupt_test t = new();
        test = t;
      end
      "die_reset": begin
        dnb_die_reset_test t = new();
        test = t;
      end
      "pm_lost_ack": begin
        dnb_pm_lost_ack_test t = new();
        test = t;
      end
      "train_lost_rsp_rfctl": begin
        dnb_train_lost_rsp_rfctl_test t = new();
        test = t;
      end
      "train_lost_rsp_retrain_rfctl": begin
        dnb_train_lost_rsp_retrain_rfctl_test t = new();
        test = t;
      end
      "pm_lost_rsp": begin
        dnb_pm_lost_rsp_test t = new();
        test = t;
      end
      "train_lost_rsp_bbdfe": begin
        dnb_train_lost_rsp_bbdfe_test t = new();
        test = t;
      end
      "wconv_wr_rd": begin
        dnb_wconv_wr_rd_test t = new();
        test = t;
      end
      "wconv_stream": begin
        dnb_wconv_stream_test t = new();
        test = t;
      end
      "wconv_linkdrop": begin
        dnb_wconv_linkdrop_test t = new();
        test = t;
      end
      "wconv_perf": begin
        dnb_wconv_perf_test t = new();
        test = t;
      end
      "wconv_perf_rfctl": begin
        dnb_wconv_perf_rfctl_test t = new();
        test = t;
      end
      "err_nop_idle_f68": begin
        dnb_err_nop_idle_f68_test t = new();
        test = t;
      end
      "err_nop_idle_f256": begin
        dnb_err_nop_idle_f256_test t = new();
        test = t;
      end
      // Margin sweeps and link health (margin_active_rfctl and margin_active_bbdfe share a class)
      "margin_active_rfctl", "margin_active_bbdfe": begin
        dnb_margin_active_test t = new();
        test = t;
      end
      "link_health_rfctl": begin
        dnb_link_health_rfctl_test t = new();
        test = t;
      end
      "sw_margin": begin
        dnb_sw_margin_test t = new();
        test = t;
      end
      "fec_bringup_bbdfe": begin
        dnb_fec_bringup_bbdfe_test t = new();
        test = t;
      end
      "fec_errors_bbdfe": begin
        dnb_fec_errors_bbdfe_test t = new();
        test = t;
      end
      "fec_wr_4k_bbdfe": begin
        dnb_fec_wr_4k_bbdfe_test t = new();
        test = t;
      end
      "fec_perf_stream_bbdfe": begin
        dnb_fec_perf_stream_bbdfe_test t = new();
        test = t;
      end
      "failover_bbdfe": begin
        dnb_failover_bbdfe_test t = new();
        test = t;
      end
      "failover_train_bbdfe": begin
        dnb_failover_train_bbdfe_test t = new();
        test = t;
      end
      "failover_m4x16": begin
        dnb_failover_m4x16_test t = new();
        test = t;
      end
      "perf_failover_bbdfe": begin
        dnb_perf_failover_bbdfe_test t = new();
        test = t;
      end
      "sb_overflow": begin
        dnb_sb_overflow_test t = new();
        test = t;
      end
      "train_sb_stale_retrain_rfctl": begin
        dnb_train_sb_stale_retrain_rfctl_test t = new();
        test = t;
      end
      "pm_lost_ack_all": begin
        dnb_pm_lost_ack_all_test t = new();
        test = t;
      end
      "pm_lost_nak": begin
        dnb_pm_lost_nak_test t = new();
        test = t;
      end
      default: test = null;
    endcase
    return test;
  endfunction

  // Names known to create(), for the message on an unknown name.
  function automatic string names();
    return {
      "bringup_bbdfe bringup_rfctl wr_random_both wr_4k_throughput rd_random_both",
      " rd_random_both_rfctl mixed_both mixed_both_rfctl strm_tdest strm_tdest_rfctl",
      " linkdrop_wr linkdrop_wr_rfctl linkdrop_rd linkdrop_rd_rfctl retrain_traffic",
      " retrain_traffic_rfctl aclk_reset_traffic aclk_reset_traffic_rfctl perf_stream",
      " mixed_width f68_wr_rfctl raw_wr_rfctl f68_wr_bbdfe err_random_f68",
      " err_random_f256 err_cost_f256 err_directed_f68 err_final_ack_f68",
      " err_escalate_f68 err_directed_f256 err_ack_f68 err_ack_f256 err_linkerror_f68",
      " err_linkerror_f256 err_id_drop_f68 err_saturated_m2x16 pm_l1 pm_l2 pm_unacked",
      " pm_timeout",
      " axi_rule_rfctl rra_mailbox regs_top regs_loopback loopback_nolock_rfctl regs_sw",
      " regs_reset ferr_rule_burst_rfctl",
      " train_repair_stuck_rfctl train_repair_noisy_rfctl train_repair_spares_rfctl",
      " train_repair_half_rfctl train_repair_over_rfctl train_track_lane_rfctl",
      " train_clock_lane_rfctl train_valid_lane_rfctl train_reversal_rfctl",
      " train_reversal_repair_rfctl train_crossed_rfctl train_retrain_repair_rfctl",
      " train_pll_slow_rfctl train_pll_fail_rfctl train_pll_timeout_rfctl",
      " train_speed_degrade_rfctl train_speed_degrade_bbdfe train_repair_bbdfe",
      " train_repair_half_bbdfe train_reversal_bbdfe train_eq_presets_rfctl",
      " train_sb_delay_rfctl train_late_reset_rfctl train_mixed train_sb_stale_rfctl",
      " train_cmd_retrain_rfctl train_half_degrade_rfctl train_half_repair_rfctl",
      " train_mixed_repair train_mixed_degrade train_retrain_repair_bbdfe pm_late_rsp",
      " train_lane_ber_rfctl",
      " bringup_cfg train_retrain_lane_cfg train_repair_m4x16 train_skew_m4x16",
      " train_reversal_m4x16 train_degrade_m2x16",
      " train_sb_delay_retrain_rfctl train_sb_delay_retrain_bbdfe pm_abort",
      " pm_mixed pm_l2_param pm_drain_timeout pm_wake_timeout retrain_align_loss",
      " f68_zero_word sb_corrupt die_reset pm_lost_ack",
      " train_lost_rsp_rfctl train_lost_rsp_retrain_rfctl pm_lost_rsp train_lost_rsp_bbdfe",
      " wconv_wr_rd wconv_stream wconv_linkdrop wconv_perf wconv_perf_rfctl",
      " err_nop_idle_f68 err_nop_idle_f256",
      " margin_active_rfctl margin_active_bbdfe link_health_rfctl sw_margin",
      " fec_bringup_bbdfe fec_errors_bbdfe fec_wr_4k_bbdfe fec_perf_stream_bbdfe",
      " failover_bbdfe failover_train_bbdfe failover_m4x16 perf_failover_bbdfe",
      " sb_overflow train_sb_stale_retrain_rfctl pm_lost_ack_all pm_lost_nak"
    };
  endfunction

endpackage
