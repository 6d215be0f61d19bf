+incdir+rtl
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_ram_1r1w_mask.v
rtl/vd_fifo.v
rtl/vd_tile_pe.v
rtl/vd_tile_array.v
rtl/vd_tile_fbuf.v
rtl/vd_tile_wbuf.v
rtl/vd_tile_feed.v
rtl/vd_tile_ctrl.v
rtl/vd_tile_out.v
rtl/vd_tile.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_sp_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_ram_1r1w_mask_sva.sv
dv/unit/tile/tb_tile.sv
dv/sva/vd_tile_sva.sv
