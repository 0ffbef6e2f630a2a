-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f dv/assertions/common_sva.f
-f rtl/packer/packer.f
-f rtl/unpacker/unpacker.f
dv/assertions/dnb_flit_packer_sva.sv
dv/tests/packer/common/dnb_pack_sva_bind.sv
dv/assertions/dnb_flit_unpacker_sva.sv
+incdir+dv/tests/packer/common
dv/tests/packer/common/dnb_pack_tb_defs_pkg.sv
dv/tests/packer/common/dnb_pack_tb_if.sv
dv/tests/packer/common/dnb_pack_tb_pkg.sv
dv/tests/packer/common/dnb_pack_tb_harness.sv
