-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f dv/assertions/common_sva.f
rtl/tx_bridge/dnb_tx_pkg.sv
rtl/rx_bridge/dnb_rx_pkg.sv
rtl/rx_bridge/dnb_rx_evt_cdc.sv
rtl/regs/dnb_regs_pkg.sv
rtl/regs/dnb_regs_ferr.sv
dv/tests/events/rx_evt_reports/tb_rx_evt_reports.sv
