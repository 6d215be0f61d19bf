[options]
# Bounded from reset, because abc pdr did not converge within CI time at the harness's four
# entries and four requesters, nor at two of each.
mode bmc
depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_mshr_cam.v vd_mshr_expire.v vd_mshr_queue.v vd_mshr_walk.v vd_mshr.v vd_mshr_formal.sv --top vd_mshr_formal
prep -top vd_mshr_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_mshr_cam.v
rtl/vd_mshr_expire.v
rtl/vd_mshr_queue.v
rtl/vd_mshr_walk.v
rtl/vd_mshr.v
dv/formal/vd_mshr_formal.sv
