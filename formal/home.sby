[tasks]
intake_prove
snoop_flow
snoop_flow_reach
snoop_popcount
core_pipe core
core_floor core
core_room core
core_wake core
core_wake_bound core
core_lines core zero
core_lines_deep core zero
core_lines_reach core zero
core_lines_any core zero
core_acks core zero
core_acks_deep core zero
core_acks_reach core zero
core_ports core zero
core_ports_reach core zero
core_rsp_owed core zero
core_cover core zero

[options]
intake_prove: mode prove
intake_prove: depth 3
snoop_flow: mode prove
snoop_flow_reach: mode bmc
snoop_flow_reach: depth 20
snoop_flow_reach: expect fail
snoop_popcount: mode prove
snoop_popcount: depth 1
core_pipe: mode prove
core_floor: mode prove
core_room: mode prove
core_room: depth 6
core_wake: mode prove
core_wake: depth 10
core_wake_bound: mode prove
core_lines: mode bmc
core_lines: depth 28
core_lines_deep: mode bmc
core_lines_deep: depth 32
core_lines_reach: mode bmc
core_lines_reach: depth 28
core_lines_reach: expect fail
core_lines_any: mode bmc
core_lines_any: depth 32
core_acks: mode bmc
core_acks: depth 28
core_acks_deep: mode bmc
core_acks_deep: depth 32
core_acks_reach: mode bmc
core_acks_reach: depth 28
core_acks_reach: expect fail
core_ports: mode bmc
core_ports: depth 32
core_ports_reach: mode bmc
core_ports_reach: depth 32
core_ports_reach: expect fail
core_rsp_owed: mode bmc
core_rsp_owed: depth 18
core_cover: mode cover
core_cover: depth 28

[engines]
intake_prove: smtbmc yices
snoop_flow: abc pdr
snoop_flow_reach: abc bmc3
snoop_popcount: smtbmc yices
core_pipe: abc pdr
core_floor: abc pdr
core_room: smtbmc yices
core_wake: smtbmc yices
core_wake_bound: abc pdr
core_lines: abc bmc3
core_lines_deep: abc bmc3
core_lines_reach: abc bmc3
core_lines_any: abc bmc3
core_acks: abc bmc3
core_acks_deep: abc &get -n; &scl; &scorr; &put; bmc3
core_acks_reach: abc bmc3
core_ports: abc &get -n; &scl; &scorr; &put; bmc3
core_ports_reach: abc bmc3
core_rsp_owed: abc bmc3
core_cover: smtbmc yices

[script]
intake_prove: read_slang -I . bn_ram_1r1w.v bn_home_intake.v bn_home_intake_formal.sv --top bn_home_intake_formal
snoop_flow: read_slang -I . -G MASK_FREE=6 -G CHECK_POPCOUNT=0 bn_fifo.v bn_home_snoop.v bn_home_snoop_formal.sv --top bn_home_snoop_formal
snoop_flow_reach: read_slang -I . -G MASK_FREE=6 -G CHECK_POPCOUNT=0 -G REACH=1 bn_fifo.v bn_home_snoop.v bn_home_snoop_formal.sv --top bn_home_snoop_formal
snoop_popcount: read_slang -I . -G CHECK_FLOW=0 bn_fifo.v bn_home_snoop.v bn_home_snoop_formal.sv --top bn_home_snoop_formal
core_pipe: read_slang -I . -G CHECK_PIPE=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_floor: read_slang -I . -G CHECK_ACKS=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_room: read_slang -I . -G SRC_W=6 -G CHECK_ROOM=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_wake: read_slang -I . -G CHECK_WAKE=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_wake_bound: read_slang -I . -G CHECK_WAKE=2 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_lines: read_slang -I . -G CHECK_LINES=1 -G LEGAL_CACHES=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_lines_deep: read_slang -I . -G CHECK_LINES=1 -G LEGAL_CACHES=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_lines_reach: read_slang -I . -G CHECK_LINES=1 -G LEGAL_CACHES=1 -G REACH=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_lines_any: read_slang -I . -G CHECK_LINES=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_acks: read_slang -I . -G CHECK_ACKS=1 -G CHECK_COUNT=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_acks_deep: read_slang -I . -G CHECK_ACKS=1 -G CHECK_COUNT=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_acks_reach: read_slang -I . -G CHECK_ACKS=1 -G CHECK_COUNT=1 -G REACH=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_ports: read_slang -I . -G CHECK_PORTS=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_ports_reach: read_slang -I . -G CHECK_PORTS=1 -G REACH=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_rsp_owed: read_slang -I . -G CHECK_PORTS=2 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
core_cover: read_slang -I . -G COVER=1 bn_reset_sync.v bn_rr_arb.v bn_fifo.v bn_ram_1p.v bn_ram_1r1w.v bn_home_intake.v bn_home_tt_entry.v bn_home_tt_age.v bn_home_tt_line.v bn_home_tt.v bn_home_dir_victim.v bn_home_dir_action.v bn_home_dir.v bn_home_sf.v bn_home_snoop.v bn_home_rsp_in.v bn_home_rsp_out.v bn_home_lbuf.v bn_home_mem.v bn_home_regs.v bn_home.v bn_home_formal.sv --top bn_home_formal
prep
~snoop_popcount: memory_map
opt -full
setundef -anyseq
zero: setundef -init -zero

[files]
../rtl/include/bn_defs.vh
../rtl/home/include/bn_home_defs.vh
../rtl/home/include/bn_home_regs.vh
../rtl/common/bn_reset_sync.v
../rtl/common/bn_rr_arb.v
../rtl/common/bn_fifo.v
../rtl/common/bn_ram_1p.v
../rtl/common/bn_ram_1r1w.v
../rtl/home/bn_home_intake.v
../rtl/home/bn_home_tt_entry.v
../rtl/home/bn_home_tt_age.v
../rtl/home/bn_home_tt_line.v
../rtl/home/bn_home_tt.v
../rtl/home/bn_home_dir_victim.v
../rtl/home/bn_home_dir_action.v
../rtl/home/bn_home_dir.v
../rtl/home/bn_home_sf.v
../rtl/home/bn_home_snoop.v
../rtl/home/bn_home_rsp_in.v
../rtl/home/bn_home_rsp_out.v
../rtl/home/bn_home_lbuf.v
../rtl/home/bn_home_mem.v
../rtl/home/bn_home_regs.v
../rtl/home/bn_home.v
bn_home_intake_formal.sv
bn_home_snoop_formal.sv
bn_home_formal.sv
