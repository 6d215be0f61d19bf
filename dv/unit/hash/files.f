+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_mul64.v
rtl/vd_hash.v
dv/sva/vd_hash_sva.sv
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/unit/hash/tb_mul64.sv
dv/unit/hash/tb_hash.sv
