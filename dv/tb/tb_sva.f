-f dv/assertions/common_sva.f
dv/assertions/dnb_flit_packer_sva.sv
dv/assertions/dnb_flit_unpacker_sva.sv
dv/assertions/dnb_adapter_sva_pkg.sv
dv/assertions/dnb_retry_engine_sva.sv
dv/assertions/dnb_tx_bridge_sva.sv
dv/assertions/dnb_tx_axis_split_sva.sv
dv/assertions/dnb_axi_checker.sv
dv/assertions/dnb_fdi_checker.sv
dv/assertions/dnb_tb_bind.sv
dv/assertions/dnb_perf_trace_pkg.sv
dv/assertions/dnb_perf_trace.sv
dv/assertions/dnb_rx_bridge_sva.sv
dv/assertions/dnb_rx_deq_sva.sv
dv/assertions/dnb_rx_axis_pack_sva.sv
dv/assertions/dnb_regs_sva.sv
dv/assertions/dnb_sideband_sva.sv
dv/assertions/dnb_phy_sva.sv
dv/assertions/dnb_adapter_sva.sv
dv/model/dnb_fec_ref_pkg.sv
dv/assertions/dnb_adapter_fec_sva_pkg.sv
dv/assertions/dnb_adapter_fec_sva.sv
dv/assertions/dnb_lsm_pm_sva.sv
dv/assertions/dnb_ltsm_sva.sv
dv/assertions/dnb_adapter_sva_inject.sv
dv/assertions/dnb_adapter_sva_nop.sv
dv/assertions/dnb_adapter_sva_ring_pkg.sv
dv/assertions/dnb_adapter_sva_ring.sv
