+incdir+rtl/include
+incdir+rtl/home/include
-f dv/ram/ram_models.f
rtl/common/bn_ram_1p.v
rtl/home/bn_home_sf.v
rtl/home/bn_home_dir_victim.v
rtl/home/bn_home_dir_action.v
rtl/home/bn_home_dir.v
rtl/home/checkers/bn_home_dir_chk.sv
dv/unit/home_dir/tb_home_dir_pkg.sv
dv/unit/home_dir/tb_home_dir_bench.sv
dv/unit/home_dir/tb_home_dir.sv
