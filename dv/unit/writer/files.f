+incdir+rtl
rtl/vd_axi_slice.v
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_writer.v
dv/sva/vd_axi_slice_sva.sv
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_writer_sva.sv
dv/unit/writer/tb_writer.sv
