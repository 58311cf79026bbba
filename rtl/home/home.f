+incdir+rtl/include
rtl/common/bn_reset_sync.v
rtl/common/bn_rr_arb.v
rtl/common/bn_fifo.v
-f rtl/home/home_units.f
