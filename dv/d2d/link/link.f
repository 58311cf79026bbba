+incdir+dv/d2d/link
rtl/common/bn_reset_sync.v
rtl/checkers/bn_fifo_chk.sv
rtl/checkers/bn_rr_arb_chk.sv
rtl/checkers/bn_input_unit_chk.sv
rtl/checkers/bn_alloc_chk.sv
rtl/checkers/bn_output_unit_chk.sv
rtl/checkers/bn_router_chk.sv
dv/model/bn_ref_pkg.sv
dv/d2d/link/tb_d2d_link_pkg.sv
dv/d2d/link/tb_d2d_link_apb.sv
dv/d2d/link/tb_d2d_link_bond.sv
dv/d2d/link/tb_d2d_link_mon.sv
dv/d2d/link/tb_d2d_link_die.sv
dv/d2d/link/tb_d2d_link.sv
