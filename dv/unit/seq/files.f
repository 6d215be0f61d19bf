+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_seq.v
dv/sva/vd_seq_sva.sv
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/unit/seq/tb_seq.sv
