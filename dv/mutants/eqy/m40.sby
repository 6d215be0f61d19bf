[tasks]
offsets
keys
weights

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
offsets: read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_fetch_stream.v m40_check.sv --top m40_check -G ELEM_W=32 -G ELEM_SHIFT=3 -G BUF_BEATS=32 -G MAX_BURST=8 -G CNT_W=24 -G RANGE_DEPTH=2 -G RANGE_ROOM=1 -G QUEUE_DEPTH=2
keys: read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_fetch_stream.v m40_check.sv --top m40_check -G ELEM_W=64 -G ELEM_SHIFT=2 -G BUF_BEATS=256 -G MAX_BURST=32 -G CNT_W=14 -G RANGE_DEPTH=8 -G RANGE_ROOM=3 -G QUEUE_DEPTH=32 -G PACKED=1
weights: read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_fetch_stream.v m40_check.sv --top m40_check -G ELEM_W=8 -G ELEM_SHIFT=5 -G BUF_BEATS=32 -G MAX_BURST=4 -G CNT_W=11 -G RANGE_DEPTH=8 -G RANGE_ROOM=3 -G QUEUE_DEPTH=32
prep -top m40_check

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_fetch_stream.v
dv/mutants/eqy/m40_check.sv
