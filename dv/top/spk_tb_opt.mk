# ============================================================================
# spk_tb_opt.mk : compiler optimisation of the top-level simulator
# ============================================================================
# Read after the makefile that Verilator writes, in its output directory.

# Design and runtime library
OPT_FAST   = -O1
OPT_GLOBAL = -O1

# Construction and initial settling, which run once
OPT_SLOW   = -O0

# The tests of the testbench become one coroutine of over 800,000 lines, which
# the compiler takes half an hour to optimise. Verilator places it in the
# first file of the testbench module, or of the root when the module is
# inlined, and no other file comes near 16 MB. That file alone is compiled
# at -O0 without the precompiled header, which is built for -O1 and would be
# refused. The settings are private, so that the header itself keeps -O1.
TB_COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 -name '$(VM_PREFIX)_*.cpp' -size +16M)))
ifneq ($(TB_COROUTINE_OBJS),)
$(TB_COROUTINE_OBJS): private OPT_FAST = -O0
$(TB_COROUTINE_OBJS): private VK_PCH_I_FAST =
endif
