# ============================================================================
# unit.mk : MMIO master unit test
# ============================================================================
MMIO_DIR   := dv/unit/mmio
MMIO_BUILD := $(BUILD_DIR)/mmio
MMIO_SRC   := $(MMIO_DIR)/tb_mmio.sv \
              dv/checkers/spk_mmio_chk.sv \
              dv/checkers/spk_rx_stream_chk.sv \
              $(RTL_DIR)/spk_mmio.v \
              $(RTL_DIR)/spk_mmio_write.v \
              $(RTL_DIR)/spk_mmio_read.v \
              $(RTL_DIR)/spk_mmio_cpl.v \
              $(RTL_DIR)/spk_mmio_event.v \
              $(RTL_DIR)/spk_rx_stream_fifo.v \
              $(RTL_DIR)/spk_rx_router_queue.v
MMIO_MODES := mixed order slow fence rfence lreset reset werr

.PHONY: test-mmio
test-mmio:
	@set -e; for b in large small; do \
	  def=""; [ $$b = small ] && def="+define+SPK_SMALL"; \
	  mkdir -p $(MMIO_BUILD)/$$b; \
	  $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique \
	    -I$(RTL_DIR) $$def --top-module tb_mmio -Mdir $(MMIO_BUILD)/obj_$$b -o sim \
	    $(MMIO_SRC) > $(MMIO_BUILD)/build_$$b.log 2>&1 || \
	    { grep -E '%Error' $(MMIO_BUILD)/build_$$b.log; exit 1; }; \
	  seed=1; for m in $(MMIO_MODES); do \
	    $(MMIO_BUILD)/obj_$$b/sim +mode=$$m +name=mmio_$${b}_$$m +count=300 \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $(MMIO_BUILD)/$$b/$$m.log 2>&1 || \
	      { tail -n 30 $(MMIO_BUILD)/$$b/$$m.log; exit 1; }; \
	    grep -E '^RESULT' $(MMIO_BUILD)/$$b/$$m.log; \
	    seed=$$((seed + 1)); \
	  done; \
	done

UNIT_TESTS += test-mmio
