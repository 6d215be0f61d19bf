+incdir+rtl
+incdir+dv/unit/cache
rtl/vd_fifo.v
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_cache_keep.v
rtl/vd_cache_fill.v
rtl/vd_cache_hitq.v
rtl/vd_cache.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_sp_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_cache_sva.sv
dv/unit/cache/tb_cache.sv
