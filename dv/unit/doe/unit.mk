# ============================================================================
# unit.mk : DOE mailbox unit test
# ============================================================================
DOE_DIR   := dv/unit/doe
DOE_BUILD := $(BUILD_DIR)/doe
DOE_RTL   := $(RTL_DIR)/spk_doe.v \
             $(RTL_DIR)/spk_ram_sp.v
DOE_SRC   := $(DOE_DIR)/tb_doe.sv \
             dv/checkers/spk_doe_chk.sv \
             $(DOE_RTL)
DOE_MODES := basic errors abort

DOE_VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique \
              -I$(RTL_DIR) --top-module tb_doe -o sim
DOE_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# The three modes run in seconds, so the time is all in the C++ compile,
# which is left unoptimized
$(DOE_BUILD)/obj/sim: $(DOE_SRC) $(RTL_DIR)/spk_defs.vh $(DOE_DIR)/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(DOE_VFLAGS) -Mdir $(@D) $(DOE_SRC) > $(DOE_BUILD)/build.log 2>&1 || \
	  { grep -E '%Error' $(DOE_BUILD)/build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb_doe.mk $(DOE_OPT) >> $(DOE_BUILD)/build.log 2>&1 || \
	  { grep -E '%Error|error:' $(DOE_BUILD)/build.log; exit 1; }

.PHONY: test-doe lint-doe
test-doe: $(DOE_BUILD)/obj/sim
	@set -e; mkdir -p $(DOE_BUILD)/run; \
	seed=1; for m in $(DOE_MODES); do \
	  $(DOE_BUILD)/obj/sim +mode=$$m +name=doe_$$m \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(DOE_BUILD)/run/$$m.log 2>&1 || \
	    { tail -n 30 $(DOE_BUILD)/run/$$m.log; exit 1; }; \
	  grep -E '^RESULT' $(DOE_BUILD)/run/$$m.log; \
	  seed=$$((seed + 1)); \
	done

# The unit alone. It has no build parameter, so one pass covers both builds.
lint-doe:
	@$(VERILATOR) --lint-only -Wall --default-language $(LINT_LANGUAGE) -I$(RTL_DIR) --top-module spk_doe $(DOE_RTL)
	@$(SLANG) --std $(LINT_LANGUAGE) -I$(RTL_DIR) --top spk_doe $(DOE_RTL) -q --error-limit 50

UNIT_TESTS += test-doe

# Structural lint of the unit alone by the synthesis tool
.PHONY: elab-doe
elab-doe:
	@mkdir -p $(DOE_BUILD)
	@printf '%s\n' +incdir+$(RTL_DIR) $(DOE_RTL) > $(DOE_BUILD)/unit.f
	@$(call elab_cmd,spk_doe,$(DOE_BUILD)/unit.f,$(DOE_BUILD)/elab.log) || \
	  (cat $(DOE_BUILD)/elab.log; exit 1)
	@echo "elab spk_doe: no latch, loop, undriven or multiply driven net"
