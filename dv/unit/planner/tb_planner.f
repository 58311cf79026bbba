+incdir+rtl/include
rtl/ni/bn_mc_planner.v
rtl/checkers/bn_mc_planner_chk.sv
dv/unit/planner/planner_bench.sv
dv/unit/planner/tb_planner.sv
