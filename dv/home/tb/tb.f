+incdir+dv/home/tests
+incdir+dv/home/tb
dv/model/bn_ref_pkg.sv
dv/tb/bn_tb_pkg.sv
dv/tb/bn_apb_bfm.sv
dv/home/model/bn_home_ref_pkg.sv
dv/home/tb/bn_home_tb_pkg.sv
dv/home/tb/bn_home_cache_bfm.sv
dv/home/tb/bn_home_net.sv
dv/home/tb/bn_home_mem_bfm.sv
dv/home/tb/bn_home_monitor.sv
dv/home/tb/bn_home_agents.sv
dv/home/tb/tb_home.sv
