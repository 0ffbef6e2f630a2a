-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/crc/crc.f
-f rtl/retry/retry.f
-f rtl/lsm/lsm.f
+incdir+dv/tests/lsm/common
dv/tests/lsm/common/dnb_lsm_tb_if.sv
dv/tests/lsm/common/dnb_lsm_tb_pkg.sv
dv/tests/lsm/common/dnb_lsm_harness.sv
