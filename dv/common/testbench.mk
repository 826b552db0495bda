# The testbench module's own code is compiled without optimisation, because its
# initial block becomes a few large coroutines. The top-level testbench runs each
# test in a fork, which keeps them below about 110,000 lines; as one coroutine of
# 450,000 lines it took over ten minutes at -O1. The precompiled header is built at
# the design's level, so these files include the plain header instead. Both
# settings are private, so that the header, which these objects also depend on,
# is never compiled at -O0 when one of them is the first to need it.
$(VM_PREFIX)_tb_%.o: private override OPT_FAST := -O0
$(VM_PREFIX)_tb_%.o: private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
