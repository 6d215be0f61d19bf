# Rows 116 and 119 widen a zero extension in a sum that lands in a narrower register, and row 120
# reads a default that still equals the register it copies.
read_slang -I rtl rtl/vd_fifo.v rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gold
design -stash gold
read_slang -I rtl rtl/vd_fifo.v build/m116/rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
design -reset
read_slang -I rtl rtl/vd_fifo.v rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gold
design -stash gold
read_slang -I rtl rtl/vd_fifo.v build/m119/rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
design -reset
read_slang -I rtl rtl/vd_fifo.v rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gold
design -stash gold
read_slang -I rtl rtl/vd_fifo.v build/m120/rtl/vd_fetch_varint.v --top vd_fetch_varint
prep -top vd_fetch_varint
flatten
rename vd_fetch_varint gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
