# ============================================================================
# top.mk : top-level tests of Spica-EP in Verilator and the event simulator
# ============================================================================

TOP_DIR      := dv/top
TOP_BUILD    := $(BUILD_DIR)/top
TOP_MODEL    := $(abspath dv/model)

TOP_TB_FILES := $(TOP_DIR)/spk_tb_pkg.sv $(TOP_DIR)/spk_tb_link.sv $(TOP_DIR)/spk_tb_mmio.sv \
                $(TOP_DIR)/spk_tb_dma.sv $(TOP_DIR)/spk_tb_apb.sv $(TOP_DIR)/tb_spk_top.sv \
                dv/checkers/spk_top_chk.sv
TOP_TB_FILES += $(addprefix dv/checkers/,spk_apb_chk.sv spk_cfg_chk.sv spk_dma_chk.sv \
                spk_doe_chk.sv spk_gcm_chk.sv spk_key_store_chk.sv spk_mmio_chk.sv \
                spk_msix_err_chk.sv spk_rx_parser_chk.sv spk_rx_router_chk.sv \
                spk_rx_router_queue_chk.sv spk_rx_stream_chk.sv spk_tdi_chk.sv \
                spk_tx_stream_chk.sv)
TOP_TB_DEPS  := $(TOP_TB_FILES) $(TOP_DIR)/spk_tb_tests.svh $(TOP_DIR)/spk_tb_perf.svh \
                $(TOP_DIR)/spk_tb_tests_lock.svh $(TOP_DIR)/spk_tb_tests_fence.svh \
                $(TOP_DIR)/spk_tb_bridge.c $(TOP_DIR)/spk_tb_opt.mk
TOP_TB_DEPS  += $(TOP_DIR)/spk_tb_tests_msix.svh $(TOP_DIR)/spk_tb_tests_rx.svh \
                $(TOP_DIR)/spk_tb_tests_keys.svh $(TOP_DIR)/spk_tb_tests_random.svh \
                $(TOP_DIR)/spk_tb_tests_cover.svh $(TOP_DIR)/spk_tb_tests_random_block.svh \
                $(TOP_DIR)/spk_tb_tests_cpl.svh $(TOP_DIR)/spk_tb_tests_cpl_end.svh \
                $(TOP_DIR)/spk_tb_tests_random_logs.svh $(TOP_DIR)/spk_tb_tests_resets.svh \
                $(TOP_DIR)/spk_tb_tests_status.svh \
                $(TOP_DIR)/spk_tb_tests_corner.svh $(TOP_DIR)/spk_tb_tests_scrub.svh \
                $(TOP_DIR)/spk_tb_tests_aer_write.svh $(TOP_DIR)/spk_tb_tests_hold.svh \
                $(TOP_DIR)/spk_tb_tests_hold_sweep.svh $(TOP_DIR)/spk_tb_tests_hold_msix.svh \
                $(TOP_DIR)/spk_tb_tests_lock_busy.svh \
                $(TOP_DIR)/spk_tb_tests_hold_steady.svh \
                $(TOP_DIR)/spk_tb_tests_cfg_bind.svh
TOP_TB_FILES += dv/checkers/spk_top_cover.sv
TOP_TB_DEPS  += dv/checkers/spk_top_cover.sv $(TOP_DIR)/top_coverage.vlt

PY_CFLAGS  := $(shell python3-config --includes)
PY_LDFLAGS := $(shell python3-config --embed --ldflags)

# The optimisation levels are set in spk_tb_opt.mk, which the C++ build reads
# after Verilator's own makefile. Each generated file is compiled on its own,
# so that the build jobs share the large ones.
# Every top-level test waits for the two top-level builds, so each build
# compiles with half of the cores.
TOP_SIM_JOBS ?= $(shell echo $$(( $(CORES) / 2 > $(SIM_JOBS) ? $(CORES) / 2 : $(SIM_JOBS) )))

TOP_VFLAGS := --binary --timing --assert -j $(TOP_SIM_JOBS) --output-groups 0 \
              --x-initial unique --x-assign unique \
              -Wno-fatal -Wno-lint -Wno-style -Wno-WIDTH -Wno-UNOPTFLAT --top-module tb \
              -I$(TOP_DIR) -CFLAGS "$(PY_CFLAGS)" -LDFLAGS "$(PY_LDFLAGS)" \
              -MAKEFLAGS "-f $(abspath $(TOP_DIR)/spk_tb_opt.mk)"

TOP_RTL := $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh)

# Coverage builds leave the S-box to the GCM leaf test
TOP_COVERAGE_VLT := $(if $(filter 1,$(COVERAGE)),$(abspath $(TOP_DIR)/top_coverage.vlt))

# ----------------------------------------------------------------------------
# Builds, one per shipped build
# ----------------------------------------------------------------------------
# Tests run as parallel make calls, so one lock per build keeps them from
# building the same simulator twice at once.
ifeq ($(TOP_LOCKED),1)
$(TOP_BUILD)/%/Vtb: $(TOP_TB_DEPS) $(RTL_DIR)/spk_top_%.f $(TOP_RTL)
	@mkdir -p $(TOP_BUILD)/$*
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/$* -o Vtb \
	    $(TOP_COVERAGE_VLT) -f $(RTL_DIR)/spk_top_$*.f $(TOP_TB_FILES) $(TOP_DIR)/spk_tb_bridge.c \
	    > $(TOP_BUILD)/$*/build.log 2>&1 || (tail -40 $(TOP_BUILD)/$*/build.log; exit 1)
else
$(TOP_BUILD)/%/Vtb: $(TOP_TB_DEPS) $(RTL_DIR)/spk_top_%.f $(TOP_RTL)
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/$*.lock $(MAKE) --no-print-directory TOP_LOCKED=1 $@
endif

# Both simulators are built ahead of the tests, since every top-level test needs one
TEST_BUILDS += $(TOP_BUILD)/large/Vtb $(TOP_BUILD)/small/Vtb

# $(1) test, $(2) build, $(3) seed, $(4) cycle limit
top_run = SPK_MODEL_PATH=$(TOP_MODEL) $(TOP_BUILD)/$(2)/Vtb +test=$(1) +seed=$(3) \
          +max_cycles=$(4) +verilator+rand+reset+2 +verilator+seed+$(3)

# ----------------------------------------------------------------------------
# Model self-test
# ----------------------------------------------------------------------------
.PHONY: test-top-model test-model
test-top-model:
	$(PYTHON) dv/model/test_model.py
TOP_TESTS += test-top-model
test-model: test-top-model

# ----------------------------------------------------------------------------
# Top-level tests in Verilator
# ----------------------------------------------------------------------------
# name build seed cycles
# A test ends when its sequence is done. The cycle limit is only the watchdog,
# set to about four times the cycles of a passing run.
# The limit of top-perf-posted is about 1.4 times its run of 700,000 cycles,
# to bound the time that a hang costs the suite.
TOP_CASES := \
    top-enum:large:1:12000 \
    top-mmio-clear:large:2:30000 \
    top-dma-clear:large:3:15000 \
    top-stream:large:4:15000 \
    top-lock-drain:large:5:12000 \
    top-forge:large:6:12000 \
    top-reset:large:7:12000 \
    top-link-reset:large:8:12000 \
    top-credits:large:9:20000 \
    top-special:large:10:15000 \
    top-counter-max:large:11:10000 \
    top-review:large:12:24000 \
    top-random:large:13:750000 \
    top-random-2:large:21:750000 \
    top-stream-small:small:14:15000 \
    top-mmio-small:small:15:30000 \
    top-perf-posted:large:41:1000000 \
    top-perf-cpl:large:42:400000 \
    top-perf-mixed:large:43:170000 \
    top-perf-events:large:44:150000

# Lock, fence and key-set cases, and the receive release sweep.
# top-flr-reassign waits out a completion timeout and its hold, so its limit is
# twice its run, to bound the time that a hang costs the suite.
TOP_CASES += \
    top-keyset-beat:large:41:18000 \
    top-lock-beat:large:42:6000 \
    top-tag-fail:large:43:10000 \
    top-counter-queue:large:44:17000 \
    top-flr-reassign:large:45:300000 \
    top-fence-write:large:46:12000 \
    top-lock-wait:large:49:13000 \
    top-quiesce-tx:large:87:14000 \
    top-quiesce-tx-small:small:88:14000 \
    top-rx-latency:large:47:120000 \
    top-cpl-split:large:50:90000 \
    top-rx-latency-small:small:48:100000

# Receive kinds and statuses, and mixed receive traffic at full rate
TOP_CASES += \
    top-rx-status:large:68:40000 \
    top-rx-kinds:large:70:20000 \
    top-rx-mixed:large:69:120000

# MSI-X, AER and DOE cases. top-aer-timeout waits out one completion timeout.
TOP_CASES += \
    top-msix:large:61:14000 \
    top-msix-small:small:62:14000 \
    top-msix-burst:large:63:14000 \
    top-aer:large:64:60000 \
    top-aer-timeout:large:67:330000 \
    top-doe:large:65:240000 \
    top-doe-small:small:66:240000

# Fences, stream failures and resets under traffic
TOP_CASES += \
    top-fence-error:large:51:24000 \
    top-fence-flr:large:52:24000 \
    top-fence-stop:large:53:24000 \
    top-fence-flr-error:large:54:8000 \
    top-fence-pf-reset:large:55:14000 \
    top-fence-vf-disable:large:59:12000 \
    top-fence-tag-fail:large:56:12000 \
    top-fence-teardown:large:57:12000 \
    top-link-reset-axi:large:58:22000

# link_reset with a stream TLP at each depth of the receive path, one run of
# the reset, re-keying and traffic on every stream per offset. A passing run
# takes 1,334,000 cycles in the large build and 421,000 in the small one. The
# burst sweep below covers the large build in make test, so the large single
# TLP sweep runs only as test-top-link-reset-gcm, outside make test.
TOP_CASES += \
    top-link-reset-gcm-small:small:84:1700000
TOP_EXTRA_CASES += \
    top-link-reset-gcm:large:83:5400000

# link_reset in a burst of seven stream TLPs on several streams, two TLPs a
# beat in the large build, one run of the reset, re-keying and traffic per
# offset. A passing run takes 1,104,000 cycles in the large build (93 offsets)
# and 352,000 in the small one (100 offsets).
TOP_CASES += \
    top-link-reset-burst:large:85:4400000 \
    top-link-reset-burst-small:small:86:1400000

# Key reload, zeroize and key-set hazards, the receive key race, and the
# random test of the small build
TOP_CASES += \
    top-key-reload:large:71:25000 \
    top-key-zeroize:large:72:25000 \
    top-keyset-hold:large:73:20000 \
    top-rx-key-race:large:74:120000 \
    top-rx-key-race-small:small:75:120000 \
    top-random-small:small:22:380000

# First access after each reset, credits at their limits, MMIO read errors,
# firmware cases, the longest DMA bursts, the MSI-X pick and two transmit
# starts per beat
TOP_CASES += \
    top-first-access:large:71:12000 \
    top-first-access-small:small:72:12000 \
    top-credit-limits:large:73:30000 \
    top-credit-limits-small:small:79:30000 \
    top-mmio-errors:large:74:20000 \
    top-mmio-error-tail:large:80:12000 \
    top-firmware:large:75:16000 \
    top-cmd-nop:large:81:4000 \
    top-dma-longest:large:76:8000 \
    top-dma-longest-small:small:77:10000 \
    top-msix-fair:large:78:6000 \
    top-tx-two-starts:large:82:20000

# Non-posted drain against a slow MMIO target. The large build advertises 16
# non-posted header and 16 data credits, so a leak of one credit per 1,000 TLPs
# would take every header credit after 16 x 1,000 = 16,000 non-posted TLPs and
# every data credit after 16,000 configuration writes. The run sends 1,026
# reads of the length sweep and 19,200 more TLPs, 2,400 reads and 16,800
# configuration writes, so 20,226 non-posted TLPs in all. It takes 663,508
# cycles (small build 661,118). The small build advertises 8 data credits, so
# the same run covers it twice over.
TOP_CASES += \
    top-np-drain:large:83:2700000 \
    top-np-drain-small:small:84:2700000

# Completion statuses and poison off the bytes that their read expects, and
# CRS on and off the read's protection
TOP_CASES += \
    top-cpl-status-edge:large:87:95000 \
    top-cpl-status-edge-small:small:88:95000

# Completions of a read after an error status ended it, before and after its
# tag retires
TOP_CASES += \
    top-cpl-after-end:large:89:60000 \
    top-cpl-after-end-small:small:90:60000

# Outputs in every cycle of rst and link_reset, zeroization under a long
# link_reset, lock snapshots of functions never locked, KEY_STATUS after a
# refused key load, and a DOE Send without a response
TOP_CASES += \
    top-reset-quiet:large:101:20000 \
    top-reset-quiet-small:small:102:20000 \
    top-reset-ports:large:103:400000 \
    top-reset-ports-small:small:104:400000 \
    top-zeroize-hold:large:105:80000 \
    top-zeroize-hold-small:small:106:80000 \
    top-snap-unlocked:large:107:80000 \
    top-snap-unlocked-small:small:108:80000 \
    top-key-refused:large:109:60000 \
    top-key-refused-small:small:110:60000 \
    top-doe-no-response:large:111:60000 \
    top-doe-no-response-small:small:112:60000

# Header log of MMIO reads ended in error and of table accesses of the wrong
# size, a configuration write against LOCK of its function at each offset
# from rst, stream writes framed off their Length, and completions after an
# error status ended a held read of four beats
TOP_CASES += \
    top-aer-mmio-header:large:91:40000 \
    top-aer-mmio-header-small:small:92:40000 \
    top-lock-cfg-race:large:93:120000 \
    top-lock-cfg-race-small:small:94:120000 \
    top-stream-frame:large:95:160000 \
    top-stream-frame-small:small:96:160000 \
    top-cpl-end-held:large:97:60000 \
    top-cpl-end-held-small:small:98:60000

# Scrub of a function whose read tags a fence orphaned, with the R beats and
# m_tx free or held
TOP_CASES += \
    top-scrub-orphaned:large:113:400000 \
    top-scrub-orphaned-small:small:114:400000

# Header log of MMIO writes answered with SLVERR or DECERR, alone, among
# other writes and failing reads, on a stream and behind a first error
TOP_CASES += \
    top-aer-mmio-write:large:115:40000 \
    top-aer-mmio-write-small:small:116:40000

# A CfgRd0 of a VF put on s_rx at each offset from the CMD write of its LOCK
# and UNLOCK, under completion traffic that fills every cycle
TOP_CASES += \
    top-hold-stall:large:115:370000 \
    top-hold-stall-small:small:116:160000

# Host requests of VF 2 (CfgRd, CfgWr of an allowed and of a locked field,
# clear MRd and MWr) at each offset from the CMD write of LOCK, STOP, UNLOCK
# from CONFIG_LOCKED and UNLOCK from ERROR, with completions of function 1 on
# s_rx in every cycle. Each case's stall of s_rx is held to 2 cycles above the
# same requests without a command, and its outcome is checked against the
# model. Two requests a beat apart, and a configuration read of VF 3 one to
# four cycles ahead during LOCK, are swept as well. A full run takes 328,000
# cycles in the large build and 352,000 in the small one.
TOP_CASES += \
    top-hold-sweep:large:115:1320000 \
    top-hold-sweep-small:small:116:1420000

# An interrupt request of VF 2 on s_msix at each offset from the CMD write of
# LOCK, STOP and UNLOCK, and in every cycle for 40 cycles, then the same with
# requests of VF 3, each also with a CfgRd0 of VF 2 in the cycle after every
# request
TOP_CASES += \
    top-hold-msix:large:117:400000 \
    top-hold-msix-small:small:118:400000

# LOCK of VF 2, quiescent, while VF 3 and the PF receive configuration
# requests every 2 to 12 cycles, up to 16 outstanding, and with an allowed
# CfgWr of VF 2 at each offset from 4 cycles before to 4 after the CMD write.
# A passing run takes 26,000 cycles in the large build and 22,000 in the
# small one. A LOCK that does not end is given up after 1,000 cycles, and
# the case goes on once the requests have stopped.
TOP_CASES += \
    top-lock-cfg-busy:large:117:105000 \
    top-lock-cfg-busy-small:small:118:90000

# LOCK, STOP and UNLOCK of VF 2 while the host reads VF 2 at a steady rate,
# one read around its round trip, two reads or a read of VF 3 and one of VF 2
# every 39 to 41 cycles, or one read every 4 to 8 cycles, under completions of
# function 1 in every cycle. Each command must end within 32 cycles of its CMD
# write or of the end of its scrub, and its stall of s_rx is held to 2 cycles
# above the same reads without a command. A passing run must stay within
# 150,000 cycles, because the coverage build runs it at a few hundred cycles a
# second.
TOP_CASES += \
    top-hold-steady:large:117:200000 \
    top-hold-steady-small:small:118:200000

# LOCK, UNLOCK and STOP of VF 2, and STREAM_OFF of its stream with VF 2 in
# ERROR, while the host reads VF 2 every 3 to 8 cycles with up to 16 reads
# open, with function 1 idle and at full rate in both directions. Every read
# must be answered once with its data and Successful Completion, and LOCK
# must end within 32 cycles of the CMD write. A passing run takes 21,000
# cycles in the large build and 23,000 in the small one.
TOP_CASES += \
    top-cfg-bind:large:119:100000 \
    top-cfg-bind-small:small:120:100000

define top_case
.PHONY: test-$(word 1,$(1))
test-$(word 1,$(1)): $(TOP_BUILD)/$(word 2,$(1))/Vtb
	$(call top_run,$(word 1,$(1)),$(word 2,$(1)),$(word 3,$(1)),$(word 4,$(1)))
TOP_TESTS += test-$(word 1,$(1))
TEST_USES += test-$(word 1,$(1))=$(TOP_BUILD)/$(word 2,$(1))/Vtb
endef
$(foreach case,$(TOP_CASES),$(eval $(call top_case,$(subst :, ,$(case)))))

# Cases run by name only, outside make test
define top_extra_case
.PHONY: test-$(word 1,$(1))
test-$(word 1,$(1)): $(TOP_BUILD)/$(word 2,$(1))/Vtb
	$(call top_run,$(word 1,$(1)),$(word 2,$(1)),$(word 3,$(1)),$(word 4,$(1)))
endef
$(foreach case,$(TOP_EXTRA_CASES),$(eval $(call top_extra_case,$(subst :, ,$(case)))))

# The random test of the small build with events between its epochs: tag
# failures, counter mismatches, locked writes, function-level resets of locked
# and unlocked functions and one link_reset. Seed 24 draws ten stream
# failures, and UNLOCK may wait out a completion timeout and orphan hold of
# about 165,000 cycles after each, so the limit covers those waits on top of
# four passing runs of 70,000 cycles. Seed 4004 cuts stream TLPs off inside
# the receive GCM with a link_reset of one cycle and then brings its streams
# up again, and runs with the same limit.
RANDOM_EVENT_KINDS := tag_failure,counter_mismatch,locked_write,flr_locked,flr_unlocked,link_reset

.PHONY: test-top-random-events test-top-random-events-4004
test-top-random-events: $(TOP_BUILD)/small/Vtb
	$(call top_run,top-random-small,small,24,1950000) +random_kinds=$(RANDOM_EVENT_KINDS)
TOP_TESTS += test-top-random-events
TEST_USES += test-top-random-events=$(TOP_BUILD)/small/Vtb

test-top-random-events-4004: $(TOP_BUILD)/small/Vtb
	$(call top_run,top-random-small,small,4004,1950000) +random_kinds=$(RANDOM_EVENT_KINDS)
TOP_TESTS += test-top-random-events-4004
TEST_USES += test-top-random-events-4004=$(TOP_BUILD)/small/Vtb

# Random test of the whole block
# Every event kind in one run, up to three an epoch, until s_rx has carried
# 10,000 TLPs. UNLOCK after a stream failure may wait out a completion timeout
# and orphan hold of 2 x 1.25 x 2^16 + 1,024 = 164,864 cycles, once per epoch
# with a failed stream, so each limit is four passing runs plus that wait for
# each such epoch of its seed.
#   target                    seed  passing  failed epochs  limit
#   top-random-block-1          91  394,287  13             4 x 394,287 + 13 x 164,864 = 3,720,380
#   top-random-block-2          92  386,403  5              4 x 386,403 +  5 x 164,864 = 2,369,932
#   top-random-block-3          93  387,198  10             4 x 387,198 + 10 x 164,864 = 3,197,432
#   top-random-block-4        7009  393,334  7              4 x 393,334 +  7 x 164,864 = 2,727,384
#   top-random-block-small-1    94  214,432  19             4 x 214,432 + 19 x 164,864 = 3,990,144
#   top-random-block-small-2    95  426,237  13             4 x 426,237 + 13 x 164,864 = 3,848,180
#   top-random-block-small-3    96  215,554  15             4 x 215,554 + 15 x 164,864 = 3,335,176
#   top-random-block-small-4  8013  211,127  13             4 x 211,127 + 13 x 164,864 = 2,987,740
# Seeds 7009 and 8013 fail a stream before a link_reset of the same epoch,
# which must leave that stream inactive and not failed.
TOP_BLOCK_CASES := \
    top-random-block-1:top-random-block:large:91:3730000 \
    top-random-block-2:top-random-block:large:92:2370000 \
    top-random-block-3:top-random-block:large:93:3200000 \
    top-random-block-4:top-random-block:large:7009:2730000 \
    top-random-block-small-1:top-random-block-small:small:94:4000000 \
    top-random-block-small-2:top-random-block-small:small:95:3850000 \
    top-random-block-small-3:top-random-block-small:small:96:3340000 \
    top-random-block-small-4:top-random-block-small:small:8013:2990000

# target test build seed cycles
define top_block_case
.PHONY: test-$(word 1,$(1))
test-$(word 1,$(1)): $(TOP_BUILD)/$(word 3,$(1))/Vtb
	$(call top_run,$(word 2,$(1)),$(word 3,$(1)),$(word 4,$(1)),$(word 5,$(1)))
TOP_TESTS += test-$(word 1,$(1))
TEST_USES += test-$(word 1,$(1))=$(TOP_BUILD)/$(word 3,$(1))/Vtb
endef
$(foreach case,$(TOP_BLOCK_CASES),$(eval $(call top_block_case,$(subst :, ,$(case)))))

# ----------------------------------------------------------------------------
# Top-level tests in the event simulator
# ----------------------------------------------------------------------------
TOP_SIM_DIR := $(TOP_BUILD)/sim

$(TOP_SIM_DIR)/libspk_tb_bridge.so: $(TOP_DIR)/spk_tb_bridge.c
	@mkdir -p $(TOP_SIM_DIR)
	$(CC) -shared -fPIC -O1 $(PY_CFLAGS) $< -o $@ $(PY_LDFLAGS)

$(TOP_SIM_DIR)/tb_%.f: $(TOP_TB_DEPS) $(RTL_DIR)/spk_top_%.f
	@mkdir -p $(TOP_SIM_DIR)
	printf '%s\n' "-f $(RTL_DIR)/spk_top_$*.f" "+incdir+$(TOP_DIR)" $(TOP_TB_FILES) > $@

# name build seed cycles
TOP_SIM_CASES := \
    top-enum-sim:large:31:12000 \
    top-stream-sim:large:32:15000

define top_sim_case
.PHONY: test-$(word 1,$(1))
test-$(word 1,$(1)): $(TOP_SIM_DIR)/libspk_tb_bridge.so $(TOP_SIM_DIR)/tb_$(word 2,$(1)).f
	SPK_MODEL_PATH=$(TOP_MODEL) $(call sim_cmd,$(TOP_SIM_DIR)/tb_$(word 2,$(1)).f,tb,$(word 3,$(1)),-sv_lib $(TOP_SIM_DIR)/libspk_tb_bridge +test=$(word 1,$(1)) +max_cycles=$(word 4,$(1)) $(call sim_random_init,$(word 3,$(1)),spk_top),$(TOP_SIM_DIR)/$(word 1,$(1)).log); \
	status=$$$$?; cat $(TOP_SIM_DIR)/$(word 1,$(1)).log; exit $$$$status
TOP_TESTS += test-$(word 1,$(1))
TEST_USES += test-$(word 1,$(1))=
endef
$(foreach case,$(TOP_SIM_CASES),$(eval $(call top_sim_case,$(subst :, ,$(case)))))

# ----------------------------------------------------------------------------
# Gate-level tests of the small build
# ----------------------------------------------------------------------------
# The laid out netlists of the small build's units from make pnr, joined by
# the small top's glue, run the stream test, with the GCMs and the key store
# as RTL, and the reset check, with their netlists too. The unit checkers
# bind to modules that the netlists no longer have, so only the port checker
# is bound. Each run leaves its exit status for the layout report.
TOP_GATE_DIR      := $(TOP_BUILD)/gate
TOP_GATE_TB_FILES := $(TOP_DIR)/spk_tb_pkg.sv $(TOP_DIR)/spk_tb_link.sv $(TOP_DIR)/spk_tb_mmio.sv \
                     $(TOP_DIR)/spk_tb_dma.sv $(TOP_DIR)/spk_tb_apb.sv $(TOP_DIR)/tb_spk_top.sv \
                     dv/checkers/spk_top_chk.sv
TOP_GATE_TESTS    := top-stream-gate top-reset-gate

$(TOP_GATE_DIR)/top-stream-gate.f: $(TOP_TB_DEPS) $(PNR_GATE_TOP_DEPS)
	@mkdir -p $(TOP_GATE_DIR)
	printf '%s\n' "+incdir+$(RTL_DIR)" "+incdir+$(TOP_DIR)" "+define+SPK_SMALL" \
	  $(PNR_GATE_TOP_FILES) $(TOP_GATE_TB_FILES) > $@

$(TOP_GATE_DIR)/top-reset-gate.f: $(TOP_DIR)/tb_spk_top_reset.sv $(PNR_GATE_DEPS)
	@mkdir -p $(TOP_GATE_DIR)
	printf '%s\n' "+incdir+$(RTL_DIR)" "+define+SPK_SMALL" $(PNR_GATE_FILES) $(TOP_DIR)/tb_spk_top_reset.sv > $@

$(TOP_GATE_DIR)/top-stream-gate.status: $(TOP_SIM_DIR)/libspk_tb_bridge.so $(TOP_GATE_DIR)/top-stream-gate.f
	@SPK_MODEL_PATH=$(TOP_MODEL) $(call sim_cmd,$(TOP_GATE_DIR)/top-stream-gate.f,tb,14,$(PNR_GATE_SIM_FLAGS) -sv_lib $(TOP_SIM_DIR)/libspk_tb_bridge +test=top-stream-small +max_cycles=15000,$(TOP_GATE_DIR)/top-stream-gate.log); \
	echo $$? > $@; echo "gate top-stream-small: exit $$(cat $@)"

$(TOP_GATE_DIR)/top-reset-gate.status: $(TOP_GATE_DIR)/top-reset-gate.f
	@$(call sim_cmd,$(TOP_GATE_DIR)/top-reset-gate.f,tb_reset,1,$(PNR_GATE_SIM_FLAGS),$(TOP_GATE_DIR)/top-reset-gate.log); \
	echo $$? > $@; echo "gate reset from X: exit $$(cat $@)"

.PHONY: $(addprefix test-,$(TOP_GATE_TESTS))
$(addprefix test-,$(TOP_GATE_TESTS)): test-%: $(TOP_GATE_DIR)/%.status
	@tail -n 5 $(TOP_GATE_DIR)/$*.log; test "$$(cat $<)" = 0
