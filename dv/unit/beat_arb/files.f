+incdir+rtl
rtl/vd_beat_arb.v
dv/sva/vd_beat_arb_sva.sv
dv/unit/beat_arb/tb_beat_arb.sv
