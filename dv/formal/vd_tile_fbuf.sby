[options]
mode prove
depth 4
timeout 540

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vd_ram_sp_box.sv vd_ram_1r1w_box.sv vd_fifo.v vd_tile_fbuf.v vd_tile_fbuf_check.sv vd_tile_fbuf_formal.sv --top vd_tile_fbuf_formal
prep -top vd_tile_fbuf_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/vd_fifo.v
rtl/vd_tile_fbuf.v
dv/formal/vd_ram_sp_box.sv
dv/formal/vd_ram_1r1w_box.sv
dv/formal/vd_tile_fbuf_check.sv
dv/formal/vd_tile_fbuf_formal.sv
