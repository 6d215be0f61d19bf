+incdir+rtl
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_fetch_stream.v
rtl/vd_fetch_check.v
rtl/vd_fetch_emit.v
rtl/vd_fetch_varint.v
rtl/vd_fetch.v
rtl/vd_axi_slice.v
rtl/vd_axi_mux.v
dv/sva/vd_axi_mux_sva.sv
dv/sva/vd_axi_slice_sva.sv
dv/sva/vd_fetch_stream_sva.sv
dv/sva/vd_fetch_sva.sv
dv/sva/vd_fetch_varint_sva.sv
dv/unit/fetch/tb_fetch.sv
