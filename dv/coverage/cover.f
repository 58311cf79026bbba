dv/coverage/bn_input_unit_cov.sv
dv/coverage/bn_router_cov.sv
dv/coverage/bn_ni_cov.sv
dv/coverage/bn_mc_planner_cov.sv
dv/coverage/bn_reconf_cov.sv
dv/coverage/bn_home_cov.sv
dv/coverage/bn_d2d_cov.sv
