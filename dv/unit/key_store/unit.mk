# ============================================================================
# unit.mk : key store unit test, both builds
# ============================================================================

KEY_STORE_DIR   := dv/unit/key_store
KEY_STORE_BUILD := $(BUILD_DIR)/key_store
KEY_STORE_SRC   := $(RTL_DIR)/spk_key_store.v dv/checkers/spk_key_store_chk.sv \
                   $(KEY_STORE_DIR)/tb_key_store.sv
KEY_STORE_DEPS  := $(KEY_STORE_SRC) $(RTL_DIR)/spk_defs.vh $(RTL_DIR)/spk_ram_sp.v \
                   $(wildcard $(RTL_DIR)/spk_key_*.v $(RTL_DIR)/spk_aes_*.v $(RTL_DIR)/spk_gf128_*.v)
KEY_STORE_SEED_large := 11
KEY_STORE_SEED_small := 12
KEY_STORE_DEF_large  :=
KEY_STORE_DEF_small  := +define+SPK_SMALL

# $(1) build
key_store_run = $(KEY_STORE_BUILD)/$(1)/Vtb_key_store +verilator+rand+reset+2 \
  +verilator+seed+$(KEY_STORE_SEED_$(1)) +ks_diag_reads +vectors=$(KEY_STORE_BUILD)/vectors.hex +name=key_store_$(1)

.PHONY: test-key_store test-key_store-large test-key_store-small
UNIT_TESTS += test-key_store

test-key_store:
	+$(MAKE) --no-print-directory -j$(SIM_JOBS) --output-sync=target test-key_store-large test-key_store-small

$(KEY_STORE_BUILD)/vectors.hex: $(KEY_STORE_DIR)/key_ref.py
	@mkdir -p $(KEY_STORE_BUILD)
	$(PYTHON) $< --count 64 --seed 7 --out $@

# Submodules are found by file name in the RTL folder. The C++ is compiled by
# a make of its own, so that both builds share the target's job slots.
$(KEY_STORE_BUILD)/%/Vtb_key_store: $(KEY_STORE_DEPS)
	@mkdir -p $(KEY_STORE_BUILD)/$*
	$(VERILATOR) --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique --timescale 1ns/1ps \
	  -I$(RTL_DIR) -y $(RTL_DIR) $(KEY_STORE_DEF_$*) --top-module tb_key_store \
	  -Mdir $(KEY_STORE_BUILD)/$* $(KEY_STORE_SRC) > $(KEY_STORE_BUILD)/$*/build.log 2>&1 \
	  || (cat $(KEY_STORE_BUILD)/$*/build.log; exit 1)
	+$(MAKE) --no-print-directory -C $(KEY_STORE_BUILD)/$* -f Vtb_key_store.mk >> $(KEY_STORE_BUILD)/$*/build.log 2>&1 \
	  || (cat $(KEY_STORE_BUILD)/$*/build.log; exit 1)

test-key_store-large: $(KEY_STORE_BUILD)/large/Vtb_key_store $(KEY_STORE_BUILD)/vectors.hex
	$(call key_store_run,large)

test-key_store-small: $(KEY_STORE_BUILD)/small/Vtb_key_store $(KEY_STORE_BUILD)/vectors.hex
	$(call key_store_run,small)
