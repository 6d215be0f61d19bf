+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_mshr_queue.v
rtl/vd_mshr_expire.v
rtl/vd_mshr_cam.v
rtl/vd_mshr_walk.v
rtl/vd_mshr.v
rtl/vd_axi_slice.v
rtl/vd_axi_rd_port.v
rtl/vd_axi_rd.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_mshr_sva.sv
dv/sva/vd_axi_rd_sva.sv
dv/sva/vd_axi_slice_sva.sv
dv/unit/mshr/tb_mshr.sv
