+incdir+rtl
rtl/vd_fifo.v
rtl/vd_srdhm.v
rtl/vd_requant_lane.v
rtl/vd_inter_rd.v
rtl/vd_inter_out.v
rtl/vd_inter.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_inter_out_sva.sv
dv/sva/vd_inter_rd_sva.sv
dv/sva/vd_inter_sva.sv
dv/unit/inter/tb_inter.sv
