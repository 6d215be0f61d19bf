# Mutant 68 against the unchanged systolic array, run from the repository root:
#   mkdir -p build/m68 && cp -r rtl build/m68/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m68 68
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m68.ys
# A wider zero is truncated to the register, so the reset value is the same.
# The array is proved at both tile sizes of the specification.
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
