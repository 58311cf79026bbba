+incdir+rtl/d2d/include
-f dv/ram/ram_models.f
dv/gate/bn_d2d.sv
dv/gate/bn_gate_d2d_known_chk.sv
