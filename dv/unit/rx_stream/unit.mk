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
RX_STREAM_CASES := mixed errors latency tagfail cplfail slow malformed frame

# Run options per case: the latency case runs with every ready high and
# checks each stream TLP against the 20-cycle share of the budget.
RX_STREAM_OPT_mixed      := +ready=70 +cover=1 +load_every=5 +verilator+seed+1
RX_STREAM_OPT_errors     := +ready=60 +verilator+seed+2
RX_STREAM_OPT_latency    := +ready=100 +gcm_ready=100 +lat_limit=20 +verilator+seed+3
RX_STREAM_OPT_tagfail    := +ready=80 +verilator+seed+4
RX_STREAM_OPT_cplfail    := +ready=90 +verilator+seed+8
RX_STREAM_OPT_slow       := +np_block=1 +verilator+seed+5
RX_STREAM_OPT_malformed  := +ready=80 +cover=2 +verilator+seed+6
RX_STREAM_OPT_frame      := +ready=80 +cover=3 +load_every=7 +verilator+seed+10
RX_STREAM_OPT_link_reset := +link_reset_at=800 +verilator+seed+7

# Resets timed to a buffer pop, so that a credit return is due in their
# first cycle: link_reset after a posted and after a non-posted pop, and rst
# after a posted pop. They run on the mixed case.
RX_STREAM_RESETS             := link_reset_p link_reset_np reset_p
RX_STREAM_OPT_link_reset_p   := +link_reset_at=500 +reset_on=1 +verilator+seed+12
RX_STREAM_OPT_link_reset_np  := +link_reset_at=600 +reset_on=2 +verilator+seed+13
RX_STREAM_OPT_reset_p        := +link_reset_at=700 +reset_on=1 +reset_kind=1 +verilator+seed+14

RX_STREAM_DEF_large :=
RX_STREAM_DEF_small := +define+SPK_SMALL
RX_STREAM_VFLAGS    := --cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique \
                       -I$(RTL_DIR) --top-module tb_rx_stream -o sim
RX_STREAM_OPT       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# One simulator per build serves both test-rx_stream and test-rx_stream-rate.
# The test runner may start the two at once, so the builds are made under a
# lock and the later target finds them done. Every run takes well under a
# second, so the C++ is compiled without optimization, by a make of its own
# under the one that holds the lock, and both builds share its job slots.
ifeq ($(RX_STREAM_LOCKED),1)
$(RX_STREAM_BUILD)/obj_%/sim: $(RX_STREAM_SRC) $(RTL_DIR)/spk_defs.vh $(RX_STREAM_DIR)/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(RX_STREAM_VFLAGS) $(RX_STREAM_DEF_$*) -Mdir $(@D) $(RX_STREAM_SRC) \
	  > $(RX_STREAM_BUILD)/build_$*.log 2>&1 || { grep -E '%Error' $(RX_STREAM_BUILD)/build_$*.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb_rx_stream.mk $(RX_STREAM_OPT) >> $(RX_STREAM_BUILD)/build_$*.log 2>&1 || \
	  { grep -E '%Error|error:' $(RX_STREAM_BUILD)/build_$*.log; exit 1; }
endif

.PHONY: rx-stream-sims
rx-stream-sims:
	@mkdir -p $(RX_STREAM_BUILD)
	+@flock $(RX_STREAM_BUILD)/build.lock $(MAKE) --no-print-directory -j$(SIM_JOBS) RX_STREAM_LOCKED=1 \
	  $(RX_STREAM_BUILD)/obj_large/sim $(RX_STREAM_BUILD)/obj_small/sim

.PHONY: test-rx_stream
test-rx_stream: rx-stream-sims
	@set -e; for b in large small; do \
	  mkdir -p $(RX_STREAM_BUILD)/$$b; \
	  for c in $(RX_STREAM_CASES); do \
	    $(PYTHON) $(RX_STREAM_DIR)/gen_rx_stream.py --build $$b --scenario $$c \
	      --seed 1 --out $(RX_STREAM_BUILD)/$$b/$$c > /dev/null; \
	  done; \
	  for c in $(RX_STREAM_CASES) link_reset $(RX_STREAM_RESETS); do \
	    dir=$$c; \
	    case $$c in \
	      mixed) opt="$(RX_STREAM_OPT_mixed)";; \
	      errors) opt="$(RX_STREAM_OPT_errors)";; \
	      latency) opt="$(RX_STREAM_OPT_latency)";; \
	      tagfail) opt="$(RX_STREAM_OPT_tagfail)";; \
	      cplfail) opt="$(RX_STREAM_OPT_cplfail)";; \
	      slow) opt="$(RX_STREAM_OPT_slow)";; \
	      malformed) opt="$(RX_STREAM_OPT_malformed)";; \
	      frame) opt="$(RX_STREAM_OPT_frame)";; \
	      link_reset) opt="$(RX_STREAM_OPT_link_reset)"; dir=mixed;; \
	      link_reset_p) opt="$(RX_STREAM_OPT_link_reset_p)"; dir=mixed;; \
	      link_reset_np) opt="$(RX_STREAM_OPT_link_reset_np)"; dir=mixed;; \
	      reset_p) opt="$(RX_STREAM_OPT_reset_p)"; dir=mixed;; \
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
# ready high. No beat may be refused.
RX_STREAM_OPT_rate := +ready=100 +gcm_ready=100 +rate_check=1 +verilator+seed+9

.PHONY: test-rx_stream-rate
test-rx_stream-rate: rx-stream-sims
	@set -e; status=0; for b in large small; do \
	  mkdir -p $(RX_STREAM_BUILD)/$$b; \
	  for c in rate cpl_rate; do \
	    $(PYTHON) $(RX_STREAM_DIR)/gen_rx_stream.py --build $$b --scenario $$c \
	      --seed 1 --out $(RX_STREAM_BUILD)/$$b/$$c > /dev/null; \
	  done; \
	  for c in rate cpl_rate; do \
	    $(RX_STREAM_BUILD)/obj_$$b/sim +case=$(RX_STREAM_BUILD)/$$b/$$c \
	      +name=rx_stream_$${b}_$$c +verilator+rand+reset+2 $(RX_STREAM_OPT_rate) \
	      > $(RX_STREAM_BUILD)/$$b/$$c.log 2>&1 || status=1; \
	    grep -E '^(latency|rate|FAIL|RESULT)' $(RX_STREAM_BUILD)/$$b/$$c.log || \
	      tail -n 30 $(RX_STREAM_BUILD)/$$b/$$c.log; \
	  done; \
	done; exit $$status

UNIT_TESTS += test-rx_stream-rate
