rtl/checkers/bn_fifo_chk.sv
rtl/checkers/bn_rr_arb_chk.sv
rtl/checkers/bn_input_unit_chk.sv
rtl/checkers/bn_alloc_chk.sv
rtl/checkers/bn_output_unit_chk.sv
rtl/checkers/bn_router_chk.sv
rtl/checkers/bn_mc_planner_chk.sv
rtl/checkers/bn_ni_chk.sv
rtl/checkers/bn_reconf_chk.sv
rtl/checkers/bn_link_chk.sv
rtl/checkers/bn_noc_chk.sv
rtl/checkers/bn_mcast_chk.sv
rtl/checkers/bn_deliver_chk.sv
