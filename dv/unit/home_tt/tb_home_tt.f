+incdir+rtl/include
+incdir+rtl/home/include
rtl/home/bn_home_tt_entry.v
rtl/home/bn_home_tt_age.v
rtl/home/bn_home_tt_line.v
rtl/home/bn_home_tt.v
rtl/home/checkers/bn_home_tt_chk.sv
dv/unit/home_tt/tb_home_tt.sv
