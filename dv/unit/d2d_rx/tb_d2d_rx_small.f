+incdir+rtl/d2d/include
rtl/d2d/bn_d2d_rx.v
rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_rx_chk.sv
dv/unit/d2d_rx/tb_d2d_rx.sv
dv/unit/d2d_rx/tb_d2d_rx_small.sv
