# ============================================================================
# spk_tb_opt.mk : compiler optimisation of the top-level simulator
# ============================================================================
# Read after the makefile that Verilator writes, in its output directory.

# Design, testbench and runtime library
OPT_FAST   = -O1
OPT_GLOBAL = -O1

# Construction and initial settling, which run once
OPT_SLOW   = -O0
