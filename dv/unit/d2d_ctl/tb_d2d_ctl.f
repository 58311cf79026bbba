+incdir+rtl/d2d/include
rtl/d2d/bn_d2d_vote.v
rtl/d2d/bn_d2d_tword_tx.v
rtl/d2d/bn_d2d_tword_rx.v
rtl/d2d/bn_d2d_prbs.v
rtl/d2d/bn_d2d_map.v
rtl/d2d/bn_d2d_ctl.v
rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_ctl_chk.sv
dv/unit/d2d_ctl/tb_d2d_ctl_pkg.sv
dv/unit/d2d_ctl/tb_d2d_ctl_bond.sv
dv/unit/d2d_ctl/tb_d2d_ctl_lanes.sv
dv/unit/d2d_ctl/tb_d2d_ctl_words.sv
dv/unit/d2d_ctl/tb_d2d_ctl_bench.sv
dv/unit/d2d_ctl/tb_d2d_ctl.sv
