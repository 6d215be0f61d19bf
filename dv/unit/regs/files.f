+incdir+rtl
rtl/vd_regs.v
dv/sva/vd_regs_sva.sv
dv/unit/regs/tb_regs.sv
