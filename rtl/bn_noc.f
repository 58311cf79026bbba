+incdir+rtl/include
rtl/common/bn_fifo.v
rtl/common/bn_rr_arb.v
rtl/common/bn_reset_sync.v
rtl/router/bn_route_cfg.v
rtl/router/bn_route_set.v
rtl/router/bn_route_la.v
rtl/router/bn_input_unit.v
rtl/router/bn_alloc.v
rtl/router/bn_output_unit.v
rtl/router/bn_router.v
rtl/ni/bn_mc_planner.v
rtl/ni/bn_mc_copyq.v
rtl/ni/bn_ni_serial.v
rtl/ni/bn_ni_inject.v
rtl/ni/bn_ni_ej_lane.v
rtl/ni/bn_ni_rsp_sink.v
rtl/ni/bn_ni.v
rtl/ctrl/bn_go_check.v
rtl/ctrl/bn_ev_pipe.v
rtl/ctrl/bn_err_status.v
rtl/ctrl/bn_link_counters.v
rtl/ctrl/bn_reconf_fsm.v
rtl/ctrl/bn_reconf_regs.v
rtl/ctrl/bn_reconf.v
rtl/ctrl/bn_cfg_bcast.v
rtl/ctrl/bn_drain_tree.v
rtl/top/bn_tile.v
rtl/top/bn_noc.v
