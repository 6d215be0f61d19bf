+incdir+rtl
+incdir+dv/tb
-f rtl/vd_top_macros.f
-f dv/macros/models.f
-f dv/sva/sva.f
dv/tb/vd_clk_if.sv
dv/tb/vd_tb_pkg.sv
dv/tb/tb.sv
