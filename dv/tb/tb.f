+incdir+dv/tests
dv/model/bn_ref_pkg.sv
dv/tb/bn_tb_pkg.sv
dv/tb/bn_agent_bfm.sv
dv/tb/bn_apb_bfm.sv
dv/tb/tb_top.sv
