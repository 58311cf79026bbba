+incdir+rtl/home/include
rtl/common/bn_ram_1p.v
rtl/common/bn_ram_1r1w.v
rtl/home/bn_home_intake.v
rtl/home/bn_home_tt_entry.v
rtl/home/bn_home_tt_age.v
rtl/home/bn_home_tt_line.v
rtl/home/bn_home_tt.v
rtl/home/bn_home_dir_victim.v
rtl/home/bn_home_dir_action.v
rtl/home/bn_home_dir.v
rtl/home/bn_home_sf.v
rtl/home/bn_home_snoop.v
rtl/home/bn_home_rsp_in.v
rtl/home/bn_home_rsp_out.v
rtl/home/bn_home_lbuf.v
rtl/home/bn_home_mem.v
rtl/home/bn_home_regs.v
rtl/home/bn_home.v
