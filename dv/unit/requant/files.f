+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_rom_recip.v
rtl/vd_srdhm.v
rtl/vd_requant_lane.v
rtl/vd_requant.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_requant_sva.sv
dv/unit/requant/tb_requant.sv
dv/unit/requant/tb_requant_lane.sv
