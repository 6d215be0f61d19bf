[options]
mode cover
# deep enough to fill both slices behind a held beat register and deliver three beats of each
# port
depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vd_fifo.v vd_axi_slice.v vd_axi_rd_port.v vd_axi_rd.v vd_axi_rd_arb_formal.sv --top vd_axi_rd_arb_formal
prep -top vd_axi_rd_arb_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_axi_slice.v
rtl/vd_axi_rd_port.v
rtl/vd_axi_rd.v
dv/formal/vd_axi_rd_arb_formal.sv
