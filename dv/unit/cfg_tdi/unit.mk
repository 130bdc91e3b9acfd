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

.PHONY: test-cfg_tdi
UNIT_TESTS += test-cfg_tdi

# The C++ is compiled without optimization because the build dominates the run
$(CFG_TDI_BUILD)/%/Vtb_cfg_tdi: $(CFG_TDI_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique --x-assign unique --timescale 1ns/1ps \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -I$(RTL_DIR) -I$(CFG_TDI_DIR) $(CFG_TDI_DEFINE_$*) --top-module tb_cfg_tdi \
	  -Mdir $(@D) -o Vtb_cfg_tdi $(CFG_TDI_SRC) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

test-cfg_tdi: $(CFG_TDI_BUILD)/large/Vtb_cfg_tdi $(CFG_TDI_BUILD)/small/Vtb_cfg_tdi
	$(CFG_TDI_BUILD)/large/Vtb_cfg_tdi +verilator+rand+reset+2 +verilator+seed+$(CFG_TDI_SEED_large)
	$(CFG_TDI_BUILD)/small/Vtb_cfg_tdi +verilator+rand+reset+2 +verilator+seed+$(CFG_TDI_SEED_small)
