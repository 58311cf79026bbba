# The top-level testbench becomes one coroutine of about 150,000 lines, which gcc needs some twenty
# minutes to compile at -O1 and under two at -O0, so its files are built without optimization. They
# include the header itself because the precompiled one is built at -O1 and does not match.
Vtb_top_tb_top__%.o: private override OPT_FAST := -O0
Vtb_top_tb_top__%.o: private override VK_PCH_I_FAST := -include Vtb_top__pch.h
