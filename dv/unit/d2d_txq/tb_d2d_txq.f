+incdir+rtl/d2d/include
-f dv/ram/ram_models.f
rtl/common/bn_rr_arb.v
rtl/common/bn_ram_1r1w.v
rtl/d2d/bn_d2d_txq.v
rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_txq_chk.sv
dv/unit/d2d_txq/tb_d2d_txq_bench.sv
dv/unit/d2d_txq/tb_d2d_txq.sv
