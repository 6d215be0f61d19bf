+incdir+dv/tb
+define+VD_NETLIST
dv/tb/vd_clk_if.sv
dv/tb/vd_tb_pkg.sv
dv/tb/tb.sv
