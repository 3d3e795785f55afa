# ============================================================================
# top_opt.mk
# Compile settings of single files of the tb_top build
# ============================================================================

# The testbench's main coroutine holds every test case and fills one C++
# file of about 12 MB, which takes about 45 minutes at -O1. It is compiled
# at -O0 while the design keeps -O1. A precompiled header must match the
# optimization level, so this file is compiled without it.
Vtb_top_tb_top__0.o: override OPT_FAST = -O0
Vtb_top_tb_top__0.o: override VK_PCH_I_FAST =
