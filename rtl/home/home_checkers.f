rtl/home/checkers/bn_home_rsp_out_chk.sv
rtl/home/checkers/bn_home_regs_chk.sv
