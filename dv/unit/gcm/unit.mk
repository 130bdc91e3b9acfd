# ============================================================================
# unit.mk : GCM datapath unit tests, leaves and both builds
# ============================================================================

GCM_DIR   := dv/unit/gcm
GCM_BUILD := $(BUILD_DIR)/gcm
GCM_LEAF_RTL := $(addprefix $(RTL_DIR)/,spk_aes_sbox.v spk_aes_round.v spk_gf128_mul_part.v \
                  spk_gf128_reduce.v spk_gf128_mul.v)
GCM_RTL   := $(GCM_LEAF_RTL) $(addprefix $(RTL_DIR)/,spk_gcm_keystream.v spk_gcm_ghash.v \
               spk_gcm_align.v spk_gcm_issue.v spk_gcm_sched.v spk_gcm_input.v spk_gcm_key_read.v spk_gcm_beat.v \
               spk_gcm_tag_queue.v spk_gcm_hash.v spk_gcm.v \
               spk_ram_1r1w.v)
GCM_SRC   := $(GCM_RTL) dv/checkers/spk_gcm_chk.sv $(GCM_DIR)/tb_gcm.sv
GCM_MODEL := $(GCM_DIR)/gcm_model.py

GCM_SEED_large     := 21
GCM_SEED_small     := 22
GCM_SEED_rx_large  := 23
GCM_SEED_rx_small  := 24
GCM_DEF_large      :=
GCM_DEF_small      := +define+SPK_SMALL
GCM_DEF_rx_large   := +define+GCM_HASH_INPUT
GCM_DEF_rx_small   := +define+SPK_SMALL +define+GCM_HASH_INPUT
GCM_BYTES_large    := 64
GCM_BYTES_small    := 32
GCM_BYTES_rx_large := 64
GCM_BYTES_rx_small := 32
GCM_KEYW_large     := 7
GCM_KEYW_small     := 5
GCM_KEYW_rx_large  := 7
GCM_KEYW_rx_small  := 5
GCM_GEN_rx_large   := --decrypt-only
GCM_GEN_rx_small   := --decrypt-only
GCM_CUTS           := 40

# The model is large C++, so the slow paths build without optimization. The
# C++ is compiled by a make of its own under this one, so that every build of
# the target shares the target's job slots.
GCM_VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique -I$(RTL_DIR)
GCM_OPT    := OPT_SLOW=-O0 OPT_FAST=-O1

# $(1) folder, $(2) top module
gcm_compile = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(GCM_OPT) >> $(1)/build.log 2>&1 || \
  (cat $(1)/build.log; exit 1)

.PHONY: test-gcm test-gcm-leaf test-gcm-large test-gcm-small test-gcm-rx_large test-gcm-rx_small \
        test-gcm-rx_small-seed25
UNIT_TESTS += test-gcm

# Both builds, and both again with the input hashed as on the receive side,
# each model taking about 80 s of CPU to compile. Each run also cuts TLPs
# inside the datapath with one-cycle resets and sends them again, which the
# GHASH ring must survive clean.
test-gcm:
	+$(MAKE) --no-print-directory -j$(SIM_JOBS) --output-sync=target test-gcm-leaf test-gcm-large \
	  test-gcm-small test-gcm-rx_large test-gcm-rx_small test-gcm-rx_small-seed25

$(GCM_BUILD)/leaf_aes.txt: $(GCM_DIR)/gen_leaf_vectors.py $(GCM_MODEL)
	@mkdir -p $(GCM_BUILD)
	$(PYTHON) $< --out $(GCM_BUILD) --seed 20

$(GCM_BUILD)/leaf/Vtb_gcm_leaf: $(GCM_LEAF_RTL) $(GCM_DIR)/tb_gcm_leaf.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(GCM_VFLAGS) --top-module tb_gcm_leaf -Mdir $(@D) \
	  $(GCM_LEAF_RTL) $(GCM_DIR)/tb_gcm_leaf.sv > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+$(call gcm_compile,$(@D),tb_gcm_leaf)

test-gcm-leaf: $(GCM_BUILD)/leaf/Vtb_gcm_leaf $(GCM_BUILD)/leaf_aes.txt
	$(GCM_BUILD)/leaf/Vtb_gcm_leaf +verilator+rand+reset+2 +verilator+seed+20 +vectors=$(GCM_BUILD)

$(GCM_BUILD)/vectors_%.txt: $(GCM_DIR)/gen_gcm_vectors.py $(GCM_MODEL)
	@mkdir -p $(GCM_BUILD)
	$(PYTHON) $< --out $@ --bytes $(GCM_BYTES_$*) --key-width $(GCM_KEYW_$*) --seed $(GCM_SEED_$*) \
	  $(GCM_GEN_$*)

$(GCM_BUILD)/%/Vtb_gcm: $(GCM_SRC) $(GCM_DIR)/gcm_coverage.vlt $(RTL_DIR)/spk_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(GCM_VFLAGS) $(GCM_DEF_$*) --top-module tb_gcm -Mdir $(@D) \
	  $(GCM_DIR)/gcm_coverage.vlt $(GCM_SRC) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
	+$(call gcm_compile,$(@D),tb_gcm)

test-gcm-large test-gcm-small test-gcm-rx_large test-gcm-rx_small: test-gcm-%: $(GCM_BUILD)/%/Vtb_gcm $(GCM_BUILD)/vectors_%.txt
	$(GCM_BUILD)/$*/Vtb_gcm +verilator+rand+reset+2 +verilator+seed+$(GCM_SEED_$*) \
	  +vectors=$(GCM_BUILD)/vectors_$*.txt +idle=10 +cuts=$(GCM_CUTS)

# This seed once drew back-to-back short TLPs in the corner phase whose beats
# brought more GHASH blocks than the schedule could plan within the tag gap.
test-gcm-rx_small-seed25: $(GCM_BUILD)/rx_small/Vtb_gcm $(GCM_BUILD)/vectors_rx_small.txt
	$(GCM_BUILD)/rx_small/Vtb_gcm +verilator+rand+reset+2 +verilator+seed+25 \
	  +vectors=$(GCM_BUILD)/vectors_rx_small.txt +idle=10 +cuts=$(GCM_CUTS)
