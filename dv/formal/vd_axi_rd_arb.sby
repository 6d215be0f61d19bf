[options]
# Unbounded: k-induction of depth 12 at four entries, with the harness's invariants on the
# slices and the beat register.
mode prove
depth 12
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
