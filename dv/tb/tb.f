+incdir+rtl
+incdir+dv/tb
-f rtl/vd_top.f
-f dv/sva/sva.f
dv/tb/vd_clk_if.sv
dv/tb/vd_tb_pkg.sv
dv/tb/tb.sv
dv/tb/vd_cover_taps.sv
dv/tb/vd_pool_acct.sv
