# ============================================================================
# unit.mk : MSI-X and error unit test
# ============================================================================
MSIX_DIR   := dv/unit/msix_err
MSIX_BUILD := $(BUILD_DIR)/msix_err
MSIX_RTL   := $(RTL_DIR)/spk_msix_err.v \
              $(RTL_DIR)/spk_msix_err_table.v \
              $(RTL_DIR)/spk_msix_err_aer.v \
              $(RTL_DIR)/spk_msix_err_cpl.v \
              $(RTL_DIR)/spk_msix_err_entry.v \
              $(RTL_DIR)/spk_msix_err_post.v \
              $(RTL_DIR)/spk_msix_err_rr.v \
              $(RTL_DIR)/spk_ram_sp.v
MSIX_SRC   := $(MSIX_DIR)/tb_msix_err.sv \
              dv/checkers/spk_msix_err_chk.sv \
              $(MSIX_RTL)
MSIX_MODES := table mask burst aer random reset fair
MSIX_DEF_large :=
MSIX_DEF_small := +define+SPK_SMALL

# Every mode runs in about a second, so the time is all in the C++ compile,
# which is left unoptimized. The two builds compile side by side in the
# target's job slots.
MSIX_VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique \
               --output-split 20000 -I$(RTL_DIR) --top-module tb_msix_err -o sim
MSIX_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: test-msix-err lint-msix-err
test-msix-err:
	+@$(MAKE) --no-print-directory -j$(SIM_JOBS) $(MSIX_BUILD)/obj_large/sim $(MSIX_BUILD)/obj_small/sim
	@set -e; for b in large small; do \
	  mkdir -p $(MSIX_BUILD)/$$b; \
	  seed=1; for m in $(MSIX_MODES); do \
	    $(MSIX_BUILD)/obj_$$b/sim +mode=$$m +name=msix_err_$${b}_$$m +count=600 \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $(MSIX_BUILD)/$$b/$$m.log 2>&1 || \
	      { tail -n 30 $(MSIX_BUILD)/$$b/$$m.log; exit 1; }; \
	    grep -E '^RESULT' $(MSIX_BUILD)/$$b/$$m.log; \
	    seed=$$((seed + 1)); \
	  done; \
	done

$(MSIX_BUILD)/obj_%/sim: $(MSIX_SRC) $(RTL_DIR)/spk_defs.vh $(MSIX_DIR)/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(MSIX_VFLAGS) $(MSIX_DEF_$*) -Mdir $(@D) $(MSIX_SRC) > $(MSIX_BUILD)/build_$*.log 2>&1 || \
	  { grep -E '%Error' $(MSIX_BUILD)/build_$*.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb_msix_err.mk $(MSIX_OPT) >> $(MSIX_BUILD)/build_$*.log 2>&1 || \
	  { grep -E '%Error|error:' $(MSIX_BUILD)/build_$*.log; exit 1; }

# The unit alone, both builds
lint-msix-err:
	@set -e; for def in "" "-DSPK_SMALL"; do \
	  $(VERILATOR) --lint-only -Wall --default-language $(LINT_LANGUAGE) -I$(RTL_DIR) $$def --top-module spk_msix_err $(MSIX_RTL); \
	  $(SLANG) --std $(LINT_LANGUAGE) -I$(RTL_DIR) $$def --top spk_msix_err $(MSIX_RTL) -q --error-limit 50; \
	done

UNIT_TESTS += test-msix-err

# Structural lint of the unit alone by the synthesis tool
.PHONY: elab-msix-err
elab-msix-err:
	@mkdir -p $(MSIX_BUILD)
	@printf '%s\n' +incdir+$(RTL_DIR) $(MSIX_RTL) > $(MSIX_BUILD)/unit.f
	@$(call elab_cmd,spk_msix_err,$(MSIX_BUILD)/unit.f,$(MSIX_BUILD)/elab.log) || \
	  (cat $(MSIX_BUILD)/elab.log; exit 1)
	@echo "elab spk_msix_err: no latch, loop, undriven or multiply driven net"
