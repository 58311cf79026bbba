+incdir+rtl/include
dv/gate/bn_noc.sv
dv/gate/bn_gate_known_chk.sv
