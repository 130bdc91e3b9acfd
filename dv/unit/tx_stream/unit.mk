# =============================================================================
# unit.mk : transmit stream engine unit test
# =============================================================================

TX_STREAM_DIR   := dv/unit/tx_stream
TX_STREAM_BUILD := $(BUILD_DIR)/tx_stream
TX_STREAM_RTL   := $(addprefix $(RTL_DIR)/,spk_tx_stream.v spk_tx_queues.v spk_tx_queue.v \
                   spk_tx_np_queue.v spk_tx_arbiter.v spk_tx_stage.v spk_tx_packer.v \
                   spk_tx_output.v spk_tx_fifo.v spk_tx_desc_queue.v spk_tx_busy.v \
                   spk_ram_sp.v spk_ram_1r1w.v)
TX_STREAM_TB    := $(TX_STREAM_DIR)/tb_tx_stream.sv dv/checkers/spk_tx_stream_chk.sv
TX_STREAM_DEPS  := $(TX_STREAM_RTL) $(TX_STREAM_TB) $(RTL_DIR)/spk_defs.vh \
                   $(wildcard $(TX_STREAM_DIR)/*.svh) $(TX_STREAM_DIR)/gcm_dpi.c
TX_STREAM_FLAGS := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique \
                   -I$(RTL_DIR) -I$(TX_STREAM_DIR) --top-module tb_tx_stream \
                   -CFLAGS "$$($(PYTHON)-config --includes)" \
                   -LDFLAGS "$$($(PYTHON)-config --ldflags --embed)"

TX_STREAM_DEF_large :=
TX_STREAM_DEF_small := +define+SPK_SMALL

# The C++ is compiled by a make of its own, so that both builds share the
# target's job slots, and the cases run that many at a time
$(TX_STREAM_BUILD)/%/Vtb_tx_stream: $(TX_STREAM_DEPS)
	@mkdir -p $(TX_STREAM_BUILD)
	$(VERILATOR) $(TX_STREAM_FLAGS) $(TX_STREAM_DEF_$*) -Mdir $(TX_STREAM_BUILD)/$* \
	    $(TX_STREAM_TB) $(TX_STREAM_RTL) $(abspath $(TX_STREAM_DIR)/gcm_dpi.c) > $(TX_STREAM_BUILD)/$*.build.log 2>&1
	+$(MAKE) --no-print-directory -C $(TX_STREAM_BUILD)/$* -f Vtb_tx_stream.mk >> $(TX_STREAM_BUILD)/$*.build.log 2>&1

.PHONY: test-tx_stream
test-tx_stream:
	+$(MAKE) --no-print-directory -j$(SIM_JOBS) $(TX_STREAM_BUILD)/large/Vtb_tx_stream \
	  $(TX_STREAM_BUILD)/small/Vtb_tx_stream
	$(PYTHON) $(TX_STREAM_DIR)/run_tests.py --build $(TX_STREAM_BUILD) --jobs $(SIM_JOBS)

UNIT_TESTS += test-tx_stream
