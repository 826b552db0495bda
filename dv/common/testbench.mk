# The testbench module's own code is compiled without optimisation, because its
# initial block becomes one coroutine of about 200,000 lines that takes over ten
# minutes at -O1 and under one minute at -O0. The precompiled header is built at
# the design's level, so these files include the plain header instead.
$(VM_PREFIX)_tb_%.o: override OPT_FAST := -O0
$(VM_PREFIX)_tb_%.o: VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
