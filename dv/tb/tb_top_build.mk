# The test program compiles to a few very large functions that do little work per clock, so it is
# built without optimization and with the matching precompiled header; the design keeps OPT_FAST.
# private keeps the precompiled headers, which are prerequisites, out of the change.
Vtb_top_pnf_top_test%.o: private override OPT_FAST = $(OPT_SLOW)
Vtb_top_pnf_top_test%.o: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(filter Vtb_top_pnf_top_test%,$(VK_OBJS_FAST)): $(VK_PCH_H).slow.gch
