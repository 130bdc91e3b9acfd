# ============================================================================
# unit.mk : DMA unit test, large and small builds
# ============================================================================
RTL_DIR   ?= rtl
BUILD_DIR ?= build
VERILATOR ?= verilator

DMA_DIR    := dv/unit/dma
DMA_BUILD  := $(BUILD_DIR)/dma
DMA_SEED   ?= 1
DMA_SEED_2 ?= 2
DMA_RTL    := $(RTL_DIR)/spk_dma.v \
              $(RTL_DIR)/spk_dma_wr.v \
              $(RTL_DIR)/spk_dma_rd_req.v \
              $(RTL_DIR)/spk_dma_hdr.v \
              $(RTL_DIR)/spk_dma_order.v \
              $(RTL_DIR)/spk_dma_tag_pick.v \
              $(RTL_DIR)/spk_dma_tags.v \
              $(RTL_DIR)/spk_dma_rel.v \
              $(RTL_DIR)/spk_dma_cpl_buf.v \
              $(RTL_DIR)/spk_ram_1r1w.v \
              $(RTL_DIR)/spk_ram_sp.v
DMA_SRC    := $(DMA_DIR)/tb_dma.sv dv/checkers/spk_dma_chk.sv $(DMA_RTL)
DMA_VFLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique \
              -I$(RTL_DIR) --top-module tb_dma -o tb_dma
DMA_RUN    := +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED) +seed=$(DMA_SEED)
DMA_RUN_2  := +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED_2) +seed=$(DMA_SEED_2)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The runs take about a second each, so the C++ is compiled without
# optimization. It is compiled by a make of its own, so that both builds and
# the runs share the target's job slots.
DMA_OPT       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
DMA_DEF_large :=
DMA_DEF_small := +define+SPK_SMALL

$(DMA_BUILD)/%/tb_dma: $(DMA_SRC) $(RTL_DIR)/spk_defs.vh | $(DMA_BUILD)
	$(VERILATOR) $(DMA_VFLAGS) $(DMA_DEF_$*) -Mdir $(DMA_BUILD)/$* $(DMA_SRC) > $(DMA_BUILD)/$*.log 2>&1 || \
	  { cat $(DMA_BUILD)/$*.log; exit 1; }
	+$(MAKE) --no-print-directory -C $(DMA_BUILD)/$* -f Vtb_dma.mk $(DMA_OPT) >> $(DMA_BUILD)/$*.log 2>&1 || \
	  { cat $(DMA_BUILD)/$*.log; exit 1; }

$(DMA_BUILD):
	mkdir -p $@

# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
.PHONY: test-dma test-dma-large test-dma-large-2 test-dma-small
test-dma:
	+$(MAKE) --no-print-directory -j$(SIM_JOBS) --output-sync=target test-dma-large test-dma-large-2 \
	  test-dma-small

test-dma-large: $(DMA_BUILD)/large/tb_dma
	$(DMA_BUILD)/large/tb_dma $(DMA_RUN)

test-dma-large-2: $(DMA_BUILD)/large/tb_dma
	$(DMA_BUILD)/large/tb_dma $(DMA_RUN_2)

test-dma-small: $(DMA_BUILD)/small/tb_dma
	$(DMA_BUILD)/small/tb_dma $(DMA_RUN)

UNIT_TESTS += test-dma
