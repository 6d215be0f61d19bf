+incdir+rtl
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_ram_1r1w_mask.v
rtl/vd_ram_grid_sp.v
rtl/vd_ram_grid_1r1w.v
-f dv/macros/models.f
dv/sva/vd_ram_sp_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_ram_1r1w_mask_sva.sv
dv/unit/ram/tb_ram_grid.sv
