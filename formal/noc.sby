[tasks]
mcast reduced
mcast_reach reduced
mcast_stall reduced
mcast_stall_reach reduced
drain reduced
drain_long plain
drain_reach reduced
drain_deep plain
drain_body_reach plain

[options]
mcast: mode bmc
mcast: depth 24
mcast_reach: mode bmc
mcast_reach: depth 24
mcast_reach: expect fail
mcast_stall: mode bmc
mcast_stall: depth 28
mcast_stall_reach: mode bmc
mcast_stall_reach: depth 28
mcast_stall_reach: expect fail
drain: mode bmc
drain: depth 44
drain_long: mode bmc
drain_long: depth 68
drain_reach: mode bmc
drain_reach: depth 44
drain_reach: expect fail
drain_deep: mode bmc
drain_deep: depth 72
drain_body_reach: mode bmc
drain_body_reach: depth 72
drain_body_reach: expect fail

[engines]
reduced: abc &get -n; &scl; &scorr; &put; bmc3
plain: abc bmc3

[script]
mcast: read_slang -I . -G MCAST=1 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
mcast_reach: read_slang -I . -G MCAST=1 -G REACH=1 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
mcast_stall: read_slang -I . -G MCAST=1 -G STALL_MAX=4 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
mcast_stall_reach: read_slang -I . -G MCAST=1 -G REACH=1 -G STALL_MAX=4 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
drain: read_slang -I . -G MCAST=0 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
drain_long: read_slang -I . -G MCAST=0 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
drain_reach: read_slang -I . -G MCAST=0 -G REACH=1 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
drain_deep: read_slang -I . -G MCAST=0 -G RSP_TRAFFIC=1 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
drain_body_reach: read_slang -I . -G MCAST=0 -G RSP_TRAFFIC=1 -G REACH=2 bn_fifo.v bn_rr_arb.v bn_reset_sync.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_ni_inject.v bn_ni_serial.v ../../planner/bn_mc_planner.v bn_mc_copyq.v bn_ni_ej_lane.v bn_ni_rsp_sink.v bn_ni.v bn_go_check.v bn_ev_pipe.v bn_err_status.v bn_link_counters.v bn_reconf_fsm.v bn_reconf_regs.v bn_reconf.v bn_cfg_bcast.v bn_drain_tree.v bn_tile.v bn_noc.v bn_noc_formal.sv --top bn_noc_formal
prep -top bn_noc_formal
setundef -anyseq
memory_map -formal
opt -fast

[files]
../rtl/include/bn_defs.vh
../rtl/include/bn_mesh.vh
../rtl/include/bn_regs.vh
../rtl/include/bn_sideband.vh
../rtl/common/bn_fifo.v
../rtl/common/bn_rr_arb.v
../rtl/common/bn_reset_sync.v
../rtl/router/bn_route_cfg.v
../rtl/router/bn_route_set.v
../rtl/router/bn_route_la.v
../rtl/router/bn_input_unit.v
../rtl/router/bn_alloc.v
../rtl/router/bn_output_unit.v
../rtl/router/bn_router.v
../rtl/ni/bn_ni_inject.v
../rtl/ni/bn_ni_serial.v
../rtl/ni/bn_mc_copyq.v
../rtl/ni/bn_ni_ej_lane.v
../rtl/ni/bn_ni_rsp_sink.v
../rtl/ni/bn_ni.v
../rtl/ctrl/bn_go_check.v
../rtl/ctrl/bn_ev_pipe.v
../rtl/ctrl/bn_err_status.v
../rtl/ctrl/bn_link_counters.v
../rtl/ctrl/bn_reconf_fsm.v
../rtl/ctrl/bn_reconf_regs.v
../rtl/ctrl/bn_reconf.v
../rtl/ctrl/bn_cfg_bcast.v
../rtl/ctrl/bn_drain_tree.v
../rtl/top/bn_tile.v
../rtl/top/bn_noc.v
bn_noc_formal.sv
