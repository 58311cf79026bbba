+incdir+rtl/include
+incdir+rtl/home/include
-f dv/ram/ram_models.f
dv/gate/bn_home.sv
dv/gate/bn_gate_home_known_chk.sv
