rtl/home/checkers/bn_home_rsp_out_chk.sv
rtl/home/checkers/bn_home_regs_chk.sv
rtl/home/checkers/bn_home_intake_chk.sv
rtl/home/checkers/bn_home_lbuf_chk.sv
rtl/home/checkers/bn_home_mem_chk.sv
rtl/home/checkers/bn_home_snoop_chk.sv
rtl/home/checkers/bn_home_rsp_in_chk.sv
rtl/home/checkers/bn_home_dir_chk.sv
rtl/home/checkers/bn_home_tt_chk.sv
rtl/home/checkers/bn_home_chk.sv
