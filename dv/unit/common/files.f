+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_rom_recip.v
dv/unit/common/tb_vd_fifo.sv
dv/unit/common/tb_vd_ram.sv
dv/unit/common/tb_vd_rom_recip.sv
