+define+DNB_TB_M1X64
-f rtl/dnb_d2d_bbdfe.f
rtl/top/dnb_d2d_rfctl.sv
-f dv/tb/tb_sva.f
-f dv/tb/tb.f
