# ============================================================================
# tools.mk : commands of the synthesis, simulation and equivalence tools
# ============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy
EQCHECK ?= eqcheck
LAYPNR  ?= laypnr

# ----------------------------------------------------------------------------
# Structural lint of the whole design
# ----------------------------------------------------------------------------
# $(1) top module, $(2) file list, $(3) log file
ELAB_FLAGS := --rules chip --no-latches --no-async --rising-only --no-three-state
elab_cmd = $(GATESYN) lint --top $(1) $(ELAB_FLAGS) -f $(2) > $(3) 2>&1

# Warnings on text that simulation and the netlist can take differently: a
# read past the end (SV-276), a subroutine reading module nets (SV-222), a
# decision or write index on an unknown value (SV-295, SV-217) and a write
# index wider than its array (SV-254). Each fails the check unless waived.
ELAB_REFUSED := SV-276 SV-222 SV-295 SV-217 SV-254
ELAB_WAIVERS := tools/elab_waivers.txt
# $(1) log file
elab_check = $(PYTHON) tools/elab_check.py $(1) $(ELAB_WAIVERS) $(ELAB_REFUSED)

# ----------------------------------------------------------------------------
# Event simulator
# ----------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) seed, $(4) extra words, $(5) log file
sim_cmd = $(POPPY) sim -f $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# Random two-state start for the design under test
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

TOOL_VERSIONS = $(GATESYN) --version; $(POPPY) --version; $(EQCHECK) --version; $(LAYPNR) -version

# ----------------------------------------------------------------------------
# Presence of the tools
# ----------------------------------------------------------------------------
.PHONY: tools-check
tools-check:
	@for tool in $(GATESYN) $(POPPY); do \
	  command -v $$tool > /dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done
