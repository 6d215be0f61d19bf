[options]
mode bmc
# deep enough for the first expiry at cycle 20
depth 21
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_mshr_cam.v vd_mshr_expire.v vd_mshr_queue.v vd_mshr_walk.v vd_mshr.v vd_mshr_formal.sv --top vd_mshr_formal -G NUM_READS=2 -G REQUESTERS=2 -G ABORTS=0 -G WDOG_FOCUS=1
prep -top vd_mshr_formal
memory_map
opt -fast
setundef -anyseq
# abc's netlist writer refuses undefined bits that the later passes create
flatten
opt -full
techmap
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
