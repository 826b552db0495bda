# The testbench module's own code is compiled without optimisation, because its
# initial block becomes one coroutine of about 450,000 lines that takes over ten
# minutes at -O1 and a few minutes at -O0. The precompiled header is built at
# the design's level, so these files include the plain header instead. Both
# settings are private, so that the header, which these objects also depend on,
# is never compiled at -O0 when one of them is the first to need it.
$(VM_PREFIX)_tb_%.o: private override OPT_FAST := -O0
$(VM_PREFIX)_tb_%.o: private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
