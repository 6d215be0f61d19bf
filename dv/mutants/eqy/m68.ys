read_verilog -I rtl rtl/vd_tile_pe.v rtl/vd_tile_array.v
chparam -set TILE_DIM 8 vd_tile_array
prep -top vd_tile_array
flatten
rename -top gold
design -stash gold
read_verilog -I rtl rtl/vd_tile_pe.v build/m68/rtl/vd_tile_array.v
chparam -set TILE_DIM 8 vd_tile_array
prep -top vd_tile_array
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset
read_verilog -I rtl rtl/vd_tile_pe.v rtl/vd_tile_array.v
chparam -set TILE_DIM 16 vd_tile_array
prep -top vd_tile_array
flatten
rename -top gold
design -stash gold
read_verilog -I rtl rtl/vd_tile_pe.v build/m68/rtl/vd_tile_array.v
chparam -set TILE_DIM 16 vd_tile_array
prep -top vd_tile_array
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
