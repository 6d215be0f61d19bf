+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_pool_deq.v
rtl/vd_pool_read.v
rtl/vd_pool.v
dv/sva/vd_fifo_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_pool_deq_sva.sv
dv/sva/vd_pool_read_sva.sv
dv/sva/vd_pool_sva.sv
dv/unit/pool/tb_pool.sv
