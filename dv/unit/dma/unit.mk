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
DMA_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique \
              -I$(RTL_DIR) --top-module tb_dma -o tb_dma
DMA_RUN    := +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED) +seed=$(DMA_SEED)
DMA_RUN_2  := +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED_2) +seed=$(DMA_SEED_2)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
$(DMA_BUILD)/large/tb_dma: $(DMA_SRC) $(RTL_DIR)/spk_defs.vh
	$(VERILATOR) $(DMA_VFLAGS) -Mdir $(DMA_BUILD)/large $(DMA_SRC) > $(DMA_BUILD)/large.log 2>&1 || \
	  { cat $(DMA_BUILD)/large.log; exit 1; }

$(DMA_BUILD)/small/tb_dma: $(DMA_SRC) $(RTL_DIR)/spk_defs.vh
	$(VERILATOR) $(DMA_VFLAGS) +define+SPK_SMALL -Mdir $(DMA_BUILD)/small $(DMA_SRC) \
	  > $(DMA_BUILD)/small.log 2>&1 || { cat $(DMA_BUILD)/small.log; exit 1; }

$(DMA_BUILD)/large/tb_dma $(DMA_BUILD)/small/tb_dma: | $(DMA_BUILD)

$(DMA_BUILD):
	mkdir -p $@

# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
.PHONY: test-dma
test-dma: $(DMA_BUILD)/large/tb_dma $(DMA_BUILD)/small/tb_dma
	$(DMA_BUILD)/large/tb_dma $(DMA_RUN)
	$(DMA_BUILD)/large/tb_dma $(DMA_RUN_2)
	$(DMA_BUILD)/small/tb_dma $(DMA_RUN)

UNIT_TESTS += test-dma
