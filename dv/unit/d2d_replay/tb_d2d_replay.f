+incdir+rtl/d2d/include
rtl/common/bn_ram_1p.v
-f dv/ram/ram_models.f
rtl/d2d/bn_d2d_crc.v
rtl/d2d/bn_d2d_tx.v
rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_tx_chk.sv
dv/unit/d2d_replay/tb_d2d_replay_far.sv
dv/unit/d2d_replay/tb_d2d_replay_bench.sv
dv/unit/d2d_replay/tb_d2d_replay.sv
