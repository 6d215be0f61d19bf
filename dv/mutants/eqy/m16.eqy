# Mutant 16 against the unchanged sequencer, run from the repository root:
#   mkdir -p build/m16 && cp -r rtl build/m16/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m16 16
#   eqy -f dv/mutants/eqy/m16.eqy -d build/eqy16   (about nine minutes)
[gold]
read_verilog -I rtl rtl/vd_seq.v rtl/vd_ram_1r1w.v rtl/vd_fifo.v
prep -top vd_seq
memory_map

[gate]
read_verilog -I rtl build/m16/rtl/vd_seq.v rtl/vd_ram_1r1w.v rtl/vd_fifo.v
prep -top vd_seq
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
