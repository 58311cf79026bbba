[tasks]
tx_prove
tx_crc
tx_crc_burst
tx_cover
link_order cut
link_cover cut
link_bound cut
link_bound_reach cut
link_bound_deep cut
txq_prove
txq_cover
pair_credit cut
pair_credit_deep cut
pair_cover cut
pair_down cut
pair_down_deep cut
pair_down_cover cut

[options]
tx_prove: mode prove
tx_crc: mode prove
tx_crc_burst: mode prove
tx_cover: mode cover
tx_cover: depth 16
link_order: mode prove
link_order: depth 6
link_cover: mode cover
link_cover: depth 30
link_bound: mode bmc
link_bound: depth 38
link_bound_reach: mode bmc
link_bound_reach: depth 38
link_bound_reach: expect fail
link_bound_deep: mode bmc
link_bound_deep: depth 44
txq_prove: mode prove
txq_prove: depth 4
txq_cover: mode cover
txq_cover: depth 16
pair_credit: mode bmc
pair_credit: depth 16
pair_credit_deep: mode bmc
pair_credit_deep: depth 20
pair_cover: mode cover
pair_cover: depth 16
pair_down: mode bmc
pair_down: depth 16
pair_down_deep: mode bmc
pair_down_deep: depth 20
pair_down_cover: mode cover
pair_down_cover: depth 16

[engines]
tx_prove: abc pdr
tx_crc: abc pdr
tx_crc_burst: abc pdr
tx_cover: smtbmc yices
link_order: smtbmc yices
link_cover: smtbmc yices
link_bound: abc bmc3
link_bound_reach: abc bmc3
link_bound_deep: abc bmc3
txq_prove: smtbmc yices
txq_cover: smtbmc yices
pair_credit: abc bmc3
pair_credit_deep: abc bmc3
pair_cover: smtbmc yices
pair_down: abc bmc3
pair_down_deep: abc bmc3
pair_down_cover: smtbmc yices

[script]
tx_prove: read_slang -I . bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_tx_formal.sv --top bn_d2d_tx_formal
tx_crc: read_slang -I . -G CHECK_WINDOW=0 -G CHECK_CRC=1 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_tx_formal.sv --top bn_d2d_tx_formal
tx_crc_burst: read_slang -I . -G CHECK_WINDOW=0 -G CHECK_CRC=2 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_tx_formal.sv --top bn_d2d_tx_formal
tx_cover: read_slang -I . -G COVER=1 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_tx_formal.sv --top bn_d2d_tx_formal
link_order: read_slang -I . bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_link_formal.sv --top bn_d2d_link_formal
link_cover: read_slang -I . -G CHECK_ORDER=0 -G COVER=1 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_link_formal.sv --top bn_d2d_link_formal
link_bound: read_slang -I . -G CHECK_ORDER=0 -G CHECK_BOUND=1 -G FIXED_TIMERS=1 -G BOUND=21 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_link_formal.sv --top bn_d2d_link_formal
link_bound_reach: read_slang -I . -G CHECK_ORDER=0 -G CHECK_BOUND=1 -G FIXED_TIMERS=1 -G BOUND=20 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_link_formal.sv --top bn_d2d_link_formal
link_bound_deep: read_slang -I . -G CHECK_ORDER=0 -G CHECK_BOUND=1 -G FIXED_TIMERS=1 -G BOUND=21 bn_ram_1p.v bn_d2d_crc.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_link_formal.sv --top bn_d2d_link_formal
txq_prove: read_slang -I . bn_rr_arb.v bn_ram_1r1w.v bn_d2d_txq.v bn_d2d_txq_formal.sv --top bn_d2d_txq_formal
txq_cover: read_slang -I . -G COVER=1 bn_rr_arb.v bn_ram_1r1w.v bn_d2d_txq.v bn_d2d_txq_formal.sv --top bn_d2d_txq_formal
pair_credit: read_slang -I . bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
pair_credit_deep: read_slang -I . -G BOTH_WAYS=1 bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
pair_cover: read_slang -I . -G COVER=1 bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
pair_down: read_slang -I . -G ONE_RESET=1 -G BOTH_WAYS=1 -G CHECK_CREDIT=0 -G CHECK_DOWN=1 bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
pair_down_deep: read_slang -I . -G ONE_RESET=1 -G BOTH_WAYS=1 -G CHECK_CREDIT=0 -G CHECK_DOWN=1 bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
pair_down_cover: read_slang -I . -G ONE_RESET=1 -G BOTH_WAYS=1 -G CHECK_CREDIT=0 -G CHECK_DOWN=1 -G COVER=1 bn_rr_arb.v bn_ram_1p.v bn_ram_1r1w.v bn_d2d_crc.v bn_d2d_txq.v bn_d2d_tx.v bn_d2d_rx.v bn_d2d_pair_formal.sv --top bn_d2d_pair_formal
prep
cut: cutpoint w:*.u_rx.rx_syn_c3
memory_map
opt -full
setundef -anyseq

[files]
../rtl/d2d/include/bn_d2d_defs.vh
../rtl/common/bn_rr_arb.v
../rtl/common/bn_ram_1p.v
../rtl/common/bn_ram_1r1w.v
../rtl/d2d/bn_d2d_crc.v
../rtl/d2d/bn_d2d_txq.v
../rtl/d2d/bn_d2d_tx.v
../rtl/d2d/bn_d2d_rx.v
bn_d2d_tx_formal.sv
bn_d2d_link_formal.sv
bn_d2d_txq_formal.sv
bn_d2d_pair_formal.sv
