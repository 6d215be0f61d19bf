+incdir+dv/tb
dv/tb/vd_clk_if.sv
dv/tb/vd_tb_pkg.sv
dv/tb/tb_inter_vectors.sv
