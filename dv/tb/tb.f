+incdir+.
+incdir+dv/env
+incdir+dv/tb
+incdir+dv/agents
dv/if/dnb_tb_clkrst_if.sv
dv/if/dnb_tb_axi_if.sv
dv/if/dnb_tb_axis_if.sv
dv/if/dnb_tb_apb_if.sv
dv/if/dnb_tb_afe_if.sv
dv/if/dnb_tb_axi_mst_drive.sv
dv/if/dnb_tb_axi_slv_drive.sv
dv/if/dnb_tb_axis_mst_drive.sv
dv/if/dnb_tb_axis_slv_drive.sv
dv/tb/dnb_tb_cfgs_pkg.sv
dv/env/dnb_tb_pkg.sv
dv/agents/dnb_axi_agent_pkg.sv
dv/model/dnb_ref_model_pkg.sv
dv/scoreboard/dnb_scoreboard_pkg.sv
dv/coverage/dnb_cov_pkg.sv
dv/env/dnb_env_pkg.sv
dv/tb/dnb_tests_pkg.sv
dv/coverage/dnb_fdi_probe.sv
dv/coverage/dnb_cov_credit.sv
dv/coverage/dnb_cov_margin.sv
dv/coverage/dnb_cov_bind.sv
dv/models/dnb_afe_pll.sv
dv/models/dnb_afe_lane_channel.sv
dv/models/dnb_afe_sb_channel.sv
dv/models/dnb_afe_channel.sv
dv/tb/dnb_tb_die.sv
dv/tb/dnb_tb_top.sv
dv/sw/dnb_sw_dpi.c
sw/dnb_drv.c
