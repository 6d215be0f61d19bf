+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_regs.v
rtl/vd_cmd_fmap.v
rtl/vd_cmd_load.v
rtl/vd_cmd.v
dv/sva/vd_regs_sva.sv
dv/sva/vd_cmd_sva.sv
dv/sva/vd_cmd_load_sva.sv
dv/sva/vd_cmd_fmap_sva.sv
dv/unit/cmd/tb_cmd.sv
