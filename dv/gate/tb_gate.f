dv/gate/tb_gate.sv
