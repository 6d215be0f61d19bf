+define+VD_RAM_MACROS
-f dv/unit/cache/files.f
rtl/vd_ram_grid_sp.v
rtl/vd_ram_grid_1r1w.v
-f dv/macros/models.f
