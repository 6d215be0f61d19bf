+incdir+rtl
+define+VD_RAM_MACROS
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_ram_1r1w_mask.v
rtl/vd_ram_grid_sp.v
rtl/vd_ram_grid_1r1w.v
-f dv/macros/models.f
dv/unit/common/tb_vd_ram.sv
