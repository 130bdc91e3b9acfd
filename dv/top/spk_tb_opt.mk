# ============================================================================
# spk_tb_opt.mk : compiler optimisation of the top-level simulator
# ============================================================================
# Read after the makefile that Verilator writes, in its output directory.

# Design and runtime library
OPT_FAST   = -O1
OPT_GLOBAL = -O1

# Construction and initial settling, which run once
OPT_SLOW   = -O0

# The tests of the testbench become one coroutine of over 150,000 lines in the
# first file of the testbench module, or of the root when the module is
# inlined, which the compiler takes half an hour to optimise. That file is
# compiled at -O0 without the precompiled header, which is built for -O1 and
# would be refused. The settings are private, so that the header itself keeps
# -O1.
$(VM_PREFIX)___024root__0.o $(VM_PREFIX)_tb__0.o: private OPT_FAST = -O0
$(VM_PREFIX)___024root__0.o $(VM_PREFIX)_tb__0.o: private VK_PCH_I_FAST =
