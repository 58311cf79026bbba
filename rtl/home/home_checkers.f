rtl/checkers/bn_rr_arb_chk.sv
rtl/checkers/bn_fifo_chk.sv
-f rtl/home/checkers/checkers.f
