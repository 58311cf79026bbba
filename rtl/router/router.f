+incdir+rtl/include
rtl/common/bn_rr_arb.v
rtl/common/bn_fifo.v
rtl/router/bn_route_cfg.v
rtl/router/bn_route_set.v
rtl/router/bn_route_la.v
rtl/router/bn_input_unit.v
rtl/router/bn_alloc.v
rtl/router/bn_output_unit.v
rtl/router/bn_router.v
