+incdir+rtl/include
rtl/common/bn_rr_arb.v
rtl/router/bn_alloc.v
rtl/checkers/bn_rr_arb_chk.sv
rtl/checkers/bn_alloc_chk.sv
dv/unit/alloc/tb_alloc_pkg.sv
dv/unit/alloc/tb_alloc_model.sv
dv/unit/alloc/tb_alloc_monitor.sv
dv/unit/alloc/tb_alloc.sv
