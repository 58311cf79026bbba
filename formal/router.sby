[tasks]
flow
bank
mark
cover

[options]
flow: mode prove
flow: depth 2

bank: mode bmc
bank: depth 9
mark: mode bmc
mark: depth 8
cover: mode cover
cover: depth 10

[engines]
flow: smtbmc yices
bank: abc bmc3
mark: abc bmc3
cover: smtbmc yices

[script]
flow: read_slang -I . -G CHECK_BANK=0 -G CHECK_MARK=0 bn_fifo.v bn_rr_arb.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_go_check.v bn_router_formal.sv --top bn_router_formal
bank: read_slang -I . -G CHECK_FLOW=0 -G CHECK_MARK=0 bn_fifo.v bn_rr_arb.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_go_check.v bn_router_formal.sv --top bn_router_formal
mark: read_slang -I . -G CHECK_FLOW=0 -G CHECK_BANK=0 bn_fifo.v bn_rr_arb.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_go_check.v bn_router_formal.sv --top bn_router_formal
cover: read_slang -I . -G CHECK_FLOW=0 -G CHECK_BANK=0 -G CHECK_MARK=0 bn_fifo.v bn_rr_arb.v bn_route_cfg.v bn_route_set.v bn_route_la.v bn_input_unit.v bn_alloc.v bn_output_unit.v bn_router.v bn_go_check.v bn_router_formal.sv --top bn_router_formal
prep -top bn_router_formal
memory_map
opt -full
setundef -anyseq

[files]
../rtl/include/bn_defs.vh
../rtl/include/bn_mesh.vh
../rtl/common/bn_fifo.v
../rtl/common/bn_rr_arb.v
../rtl/router/bn_route_cfg.v
../rtl/router/bn_route_set.v
../rtl/router/bn_route_la.v
../rtl/router/bn_input_unit.v
../rtl/router/bn_alloc.v
../rtl/router/bn_output_unit.v
../rtl/router/bn_router.v
../rtl/ctrl/bn_go_check.v
bn_router_formal.sv
