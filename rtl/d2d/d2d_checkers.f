rtl/d2d/checkers/bn_d2d_chk_start.sv
rtl/d2d/checkers/bn_d2d_txq_chk.sv
rtl/d2d/checkers/bn_d2d_tx_chk.sv
rtl/d2d/checkers/bn_d2d_lanes_chk.sv
rtl/d2d/checkers/bn_d2d_rx_chk.sv
rtl/d2d/checkers/bn_d2d_ctl_chk.sv
rtl/d2d/checkers/bn_d2d_regs_chk.sv
rtl/d2d/checkers/bn_d2d_chk.sv
