-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/tx_bridge/tx_bridge.f
-f rtl/rx_bridge/rx_bridge.f
-f rtl/packer/packer.f
-f rtl/unpacker/unpacker.f
-f rtl/crc/crc.f
-f rtl/retry/retry.f
-f rtl/fec/fec.f
-f rtl/lsm/lsm.f
-f rtl/phy_tx/phy_tx.f
-f rtl/phy_rx/phy_rx.f
-f rtl/ltsm/ltsm.f
-f rtl/sideband/sideband.f
-f rtl/regs/regs.f
-f rtl/top/top.f
rtl/top/dnb_d2d_bbdfe.sv
