# ============================================================================
# unit.mk : configuration space, interface states and APB testbench
# ============================================================================

CFG_TDI_DIR   := dv/unit/cfg_tdi
CFG_TDI_BUILD := $(BUILD_DIR)/cfg_tdi
CFG_TDI_SRC   := $(RTL_DIR)/spk_ram_sp.v $(RTL_DIR)/spk_cfg_filter.v $(RTL_DIR)/spk_cfg_image.v \
                 $(RTL_DIR)/spk_cfg_regs.v $(RTL_DIR)/spk_cfg_engine.v \
                 $(RTL_DIR)/spk_cfg.v \
                 $(RTL_DIR)/spk_tdi.v $(RTL_DIR)/spk_tdi_cmd.v $(RTL_DIR)/spk_tdi_func.v \
                 $(RTL_DIR)/spk_apb.v \
                 dv/checkers/spk_cfg_chk.sv dv/checkers/spk_tdi_chk.sv dv/checkers/spk_apb_chk.sv \
                 $(CFG_TDI_DIR)/tb_cfg_tdi.sv
CFG_TDI_DEPS  := $(CFG_TDI_SRC) $(CFG_TDI_DIR)/tb_cfg_tdi_tests.svh $(RTL_DIR)/spk_defs.vh

CFG_TDI_DEFINE_large :=
CFG_TDI_DEFINE_small := +define+SPK_SMALL
CFG_TDI_SEED_large   := 11
CFG_TDI_SEED_small   := 23

CFG_TDI_VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
                  --timescale 1ns/1ps -I$(RTL_DIR) -I$(CFG_TDI_DIR) --top-module tb_cfg_tdi -o Vtb_cfg_tdi
CFG_TDI_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: test-cfg_tdi test-cfg_tdi-large test-cfg_tdi-small
UNIT_TESTS += test-cfg_tdi

# The C++ is compiled without optimization because the build dominates the
# run. It is compiled by a make of its own, so that both builds and both runs
# share the target's job slots.
$(CFG_TDI_BUILD)/%/Vtb_cfg_tdi: $(CFG_TDI_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(CFG_TDI_VFLAGS) $(CFG_TDI_DEFINE_$*) -Mdir $(@D) $(CFG_TDI_SRC) > $(@D)/build.log 2>&1 || \
	  (cat $(@D)/build.log; exit 1)
	+$(MAKE) --no-print-directory -C $(@D) -f Vtb_cfg_tdi.mk $(CFG_TDI_OPT) >> $(@D)/build.log 2>&1 || \
	  (cat $(@D)/build.log; exit 1)

test-cfg_tdi:
	+$(MAKE) --no-print-directory -j$(SIM_JOBS) --output-sync=target test-cfg_tdi-large test-cfg_tdi-small

test-cfg_tdi-large test-cfg_tdi-small: test-cfg_tdi-%: $(CFG_TDI_BUILD)/%/Vtb_cfg_tdi
	$(CFG_TDI_BUILD)/$*/Vtb_cfg_tdi +verilator+rand+reset+2 +verilator+seed+$(CFG_TDI_SEED_$*)
