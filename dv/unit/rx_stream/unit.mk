# ============================================================================
# unit.mk : receive stream engine unit test
# ============================================================================
RX_STREAM_DIR   := dv/unit/rx_stream
RX_STREAM_BUILD := $(BUILD_DIR)/rx_stream
RX_STREAM_SRC   := $(RX_STREAM_DIR)/tb_rx_stream.sv \
                   dv/checkers/spk_rx_stream_chk.sv \
                   $(RTL_DIR)/spk_rx_stream.v \
                   $(RTL_DIR)/spk_rx_stream_buf.v \
                   $(RTL_DIR)/spk_rx_stream_busy.v \
                   $(RTL_DIR)/spk_rx_stream_fail.v \
                   $(RTL_DIR)/spk_rx_stream_in.v \
                   $(RTL_DIR)/spk_rx_stream_skid.v \
                   $(RTL_DIR)/spk_rx_stream_early.v \
                   $(RTL_DIR)/spk_rx_stream_dec.v \
                   $(RTL_DIR)/spk_rx_stream_rec.v \
                   $(RTL_DIR)/spk_rx_stream_side.v \
                   $(RTL_DIR)/spk_rx_stream_lookup.v \
                   $(RTL_DIR)/spk_rx_stream_mask.v \
                   $(RTL_DIR)/spk_rx_stream_out.v \
                   $(RTL_DIR)/spk_rx_stream_verdict.v \
                   $(RTL_DIR)/spk_rx_stream_fifo.v \
                   $(RTL_DIR)/spk_rx_stream_fifo2.v \
                   $(RTL_DIR)/spk_rx_stream_cvq.v \
                   $(RTL_DIR)/spk_ram_1r1w.v
RX_STREAM_CASES := mixed errors latency tagfail cplfail slow malformed

# Run options per case: the latency case runs with every ready high and
# checks each stream TLP against the 20-cycle share of the budget.
RX_STREAM_OPT_mixed      := +ready=70 +cover=1 +load_every=5 +verilator+seed+1
RX_STREAM_OPT_errors     := +ready=60 +verilator+seed+2
RX_STREAM_OPT_latency    := +ready=100 +gcm_ready=100 +lat_limit=20 +verilator+seed+3
RX_STREAM_OPT_tagfail    := +ready=80 +verilator+seed+4
RX_STREAM_OPT_cplfail    := +ready=90 +verilator+seed+8
RX_STREAM_OPT_slow       := +np_block=1 +verilator+seed+5
RX_STREAM_OPT_malformed  := +ready=80 +cover=2 +verilator+seed+6
RX_STREAM_OPT_link_reset := +link_reset_at=800 +verilator+seed+7

.PHONY: test-rx_stream
test-rx_stream:
	@set -e; for b in large small; do \
	  def=""; [ $$b = small ] && def="+define+SPK_SMALL"; \
	  mkdir -p $(RX_STREAM_BUILD)/$$b; \
	  for c in $(RX_STREAM_CASES); do \
	    $(PYTHON) $(RX_STREAM_DIR)/gen_rx_stream.py --build $$b --scenario $$c \
	      --seed 1 --out $(RX_STREAM_BUILD)/$$b/$$c > /dev/null; \
	  done; \
	  $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique \
	    -I$(RTL_DIR) $$def --top-module tb_rx_stream -Mdir $(RX_STREAM_BUILD)/obj_$$b -o sim \
	    $(RX_STREAM_SRC) > $(RX_STREAM_BUILD)/build_$$b.log 2>&1 || \
	    { grep -E '%Error' $(RX_STREAM_BUILD)/build_$$b.log; exit 1; }; \
	  for c in $(RX_STREAM_CASES) link_reset; do \
	    dir=$$c; \
	    case $$c in \
	      mixed) opt="$(RX_STREAM_OPT_mixed)";; \
	      errors) opt="$(RX_STREAM_OPT_errors)";; \
	      latency) opt="$(RX_STREAM_OPT_latency)";; \
	      tagfail) opt="$(RX_STREAM_OPT_tagfail)";; \
	      cplfail) opt="$(RX_STREAM_OPT_cplfail)";; \
	      slow) opt="$(RX_STREAM_OPT_slow)";; \
	      malformed) opt="$(RX_STREAM_OPT_malformed)";; \
	      link_reset) opt="$(RX_STREAM_OPT_link_reset)"; dir=mixed;; \
	    esac; \
	    $(RX_STREAM_BUILD)/obj_$$b/sim +case=$(RX_STREAM_BUILD)/$$b/$$dir \
	      +name=rx_stream_$${b}_$$c +verilator+rand+reset+2 $$opt \
	      > $(RX_STREAM_BUILD)/$$b/$$c.log 2>&1 || \
	      { tail -n 30 $(RX_STREAM_BUILD)/$$b/$$c.log; exit 1; }; \
	    grep -E '^(latency|RESULT)' $(RX_STREAM_BUILD)/$$b/$$c.log; \
	  done; \
	done

UNIT_TESTS += test-rx_stream

# The same cases against the real receive GCM datapath instead of the model,
# large build only. It depends on the GCM sources and builds in about 90 s.
RX_STREAM_GCM_RTL := $(addprefix $(RTL_DIR)/,spk_aes_sbox.v spk_aes_round.v \
                       spk_gf128_mul_part.v spk_gf128_reduce.v spk_gf128_mul.v \
                       spk_gcm_keystream.v spk_gcm_ghash.v spk_gcm_hash.v spk_gcm_align.v spk_gcm.v)

.PHONY: test-rx_stream-gcm
test-rx_stream-gcm:
	@set -e; mkdir -p $(RX_STREAM_BUILD)/large; \
	for c in $(RX_STREAM_CASES); do \
	  $(PYTHON) $(RX_STREAM_DIR)/gen_rx_stream.py --build large --scenario $$c \
	    --seed 1 --keys --out $(RX_STREAM_BUILD)/large/$$c > /dev/null; \
	done; \
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique \
	  -I$(RTL_DIR) +define+RX_REAL_GCM --top-module tb_rx_stream \
	  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" -Mdir $(RX_STREAM_BUILD)/obj_gcm -o sim \
	  $(RX_STREAM_SRC) $(RX_STREAM_GCM_RTL) > $(RX_STREAM_BUILD)/build_gcm.log 2>&1 || \
	  { grep -E '%Error' $(RX_STREAM_BUILD)/build_gcm.log; exit 1; }; \
	for c in $(RX_STREAM_CASES); do \
	  $(RX_STREAM_BUILD)/obj_gcm/sim +case=$(RX_STREAM_BUILD)/large/$$c \
	    +name=rx_stream_gcm_$$c +verilator+rand+reset+2 +verilator+seed+11 \
	    $$( [ $$c = slow ] && echo +np_block=1 ) \
	    > $(RX_STREAM_BUILD)/large/gcm_$$c.log 2>&1 || \
	    { tail -n 30 $(RX_STREAM_BUILD)/large/gcm_$$c.log; exit 1; }; \
	  grep -E '^(latency|RESULT)' $(RX_STREAM_BUILD)/large/gcm_$$c.log; \
	done

# Throughput at full rate: posted writes and completions of every size on
# every stream, and 256-byte completions alone, back to back, with every
# ready high. No beat may be refused. The simulator has its own folder, because
# the test runner may build it while test-rx_stream builds its own.
RX_STREAM_OPT_rate := +ready=100 +gcm_ready=100 +rate_check=1 +verilator+seed+9

.PHONY: test-rx_stream-rate
test-rx_stream-rate:
	@set -e; status=0; for b in large small; do \
	  def=""; [ $$b = small ] && def="+define+SPK_SMALL"; \
	  mkdir -p $(RX_STREAM_BUILD)/$$b; \
	  for c in rate cpl_rate; do \
	    $(PYTHON) $(RX_STREAM_DIR)/gen_rx_stream.py --build $$b --scenario $$c \
	      --seed 1 --out $(RX_STREAM_BUILD)/$$b/$$c > /dev/null; \
	  done; \
	  $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(SIM_JOBS) --x-initial unique \
	    -I$(RTL_DIR) $$def --top-module tb_rx_stream -Mdir $(RX_STREAM_BUILD)/obj_rate_$$b -o sim \
	    $(RX_STREAM_SRC) > $(RX_STREAM_BUILD)/build_rate_$$b.log 2>&1 || \
	    { grep -E '%Error' $(RX_STREAM_BUILD)/build_rate_$$b.log; exit 1; }; \
	  for c in rate cpl_rate; do \
	    $(RX_STREAM_BUILD)/obj_rate_$$b/sim +case=$(RX_STREAM_BUILD)/$$b/$$c \
	      +name=rx_stream_$${b}_$$c +verilator+rand+reset+2 $(RX_STREAM_OPT_rate) \
	      > $(RX_STREAM_BUILD)/$$b/$$c.log 2>&1 || status=1; \
	    grep -E '^(latency|rate|FAIL|RESULT)' $(RX_STREAM_BUILD)/$$b/$$c.log || \
	      tail -n 30 $(RX_STREAM_BUILD)/$$b/$$c.log; \
	  done; \
	done; exit $$status

UNIT_TESTS += test-rx_stream-rate
