+incdir+rtl/include
rtl/ctrl/bn_go_check.v
rtl/ctrl/bn_ev_pipe.v
rtl/ctrl/bn_err_status.v
rtl/ctrl/bn_link_counters.v
rtl/ctrl/bn_reconf_fsm.v
rtl/ctrl/bn_reconf_regs.v
rtl/ctrl/bn_reconf.v
rtl/checkers/bn_reconf_chk.sv
dv/unit/reconf/tb_reconf.sv
dv/unit/reconf/tb_reconf_small.sv
