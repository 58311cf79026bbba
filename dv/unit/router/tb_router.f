-f rtl/router/router.f
rtl/checkers/bn_fifo_chk.sv
rtl/checkers/bn_rr_arb_chk.sv
rtl/checkers/bn_input_unit_chk.sv
rtl/checkers/bn_alloc_chk.sv
rtl/checkers/bn_output_unit_chk.sv
rtl/checkers/bn_router_chk.sv
dv/unit/router/tb_router_env.sv
dv/unit/router/tb_router.sv
