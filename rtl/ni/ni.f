+incdir+rtl/include
rtl/common/bn_rr_arb.v
rtl/common/bn_fifo.v
rtl/router/bn_route_set.v
rtl/router/bn_route_la.v
rtl/ni/bn_mc_planner.v
rtl/ni/bn_mc_copyq.v
rtl/ni/bn_ni_serial.v
rtl/ni/bn_ni_inject.v
rtl/ni/bn_ni_ej_lane.v
rtl/ni/bn_ni_rsp_sink.v
rtl/ni/bn_ni.v
