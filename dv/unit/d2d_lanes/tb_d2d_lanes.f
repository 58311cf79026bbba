+incdir+rtl/d2d/include
rtl/d2d/bn_d2d_lanes.v
rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_lanes_chk.sv
dv/unit/d2d_lanes/tb_d2d_lanes_bench.sv
dv/unit/d2d_lanes/tb_d2d_lanes.sv
