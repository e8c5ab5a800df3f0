# ============================================================================
# tb_build.mk  Compiler settings of the Verilator testbench builds
# ============================================================================
# Read by make after the model's own makefile, in the model's folder.
# PLAIN names the generated sources that are compiled without optimization.

PLAIN_OBJS = $(addsuffix .o,$(PLAIN))

# Each initial block of a testbench becomes one coroutine with every task it
# calls inlined, over 170,000 lines in one function for tb_top. GCC spends
# more than ten minutes at -O1 on that function, most of it in SSA updates,
# and the whole build waits for it, so such files are compiled at -O0. The
# test sequence is not where the run time goes, and the runs measured with
# it unoptimized were as fast as before. The precompiled header was built
# with optimization and is refused there, so these files read the header
# itself.
$(PLAIN_OBJS): private CPPFLAGS += -O0
$(PLAIN_OBJS): private VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
$(PLAIN_OBJS): private VK_PCH_I_SLOW = -include $(VM_PREFIX)__pch.h

# Cold code, run once at start-up: construction, the first settling of the
# design and the coverage point table
$(VK_OBJS_SLOW) $(VK_PCH_H).slow.gch: private CPPFLAGS += -O0
