+incdir+dv/d2d/tests
+incdir+dv/d2d/tb
+incdir+rtl/d2d/include
dv/model/bn_ref_pkg.sv
dv/tb/bn_tb_pkg.sv
dv/tb/bn_apb_bfm.sv
dv/d2d/model/bn_d2d_ref_pkg.sv
dv/d2d/tb/bn_d2d_bond.sv
dv/d2d/tb/bn_d2d_port_bfm.sv
dv/d2d/tb/tb_d2d.sv
