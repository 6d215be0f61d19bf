+define+VD_RAM_MACROS
-f rtl/vd_top.f
rtl/vd_ram_grid_1r1w.v
rtl/vd_ram_grid_sp.v
