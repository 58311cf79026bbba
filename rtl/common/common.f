rtl/common/bn_fifo.v
rtl/common/bn_rr_arb.v
rtl/common/bn_reset_sync.v
