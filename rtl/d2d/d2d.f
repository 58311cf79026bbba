+incdir+rtl/d2d/include
rtl/common/bn_reset_sync_clk.v
rtl/common/bn_rr_arb.v
rtl/common/bn_ram_1p.v
rtl/common/bn_ram_1r1w.v
rtl/d2d/bn_d2d_crc.v
rtl/d2d/bn_d2d_txq.v
rtl/d2d/bn_d2d_tx.v
rtl/d2d/bn_d2d_lanes.v
rtl/d2d/bn_d2d_rx.v
rtl/d2d/bn_d2d_vote.v
rtl/d2d/bn_d2d_tword_tx.v
rtl/d2d/bn_d2d_tword_rx.v
rtl/d2d/bn_d2d_prbs.v
rtl/d2d/bn_d2d_map.v
rtl/d2d/bn_d2d_ctl.v
rtl/d2d/bn_d2d_regs.v
rtl/d2d/bn_d2d.v
