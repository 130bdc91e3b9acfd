# ============================================================================
# synth.mk : synthesis of the large build at the ASAP7 slow corner
# ============================================================================

SYN_DIR         ?= syn
SYN_BUILD       ?= $(BUILD_DIR)/synth
SYN_THREADS     ?= 2
SYN_TIMEOUT     ?= 600
SYN_TOP_TIMEOUT ?= 1200
FLOW_HOME       ?= /opt/orfs/flow

# Arrays above this size are refused unless the RAM wrappers map them to
# macros. Raise it only to look at the timing of a unit that is refused.
SYN_MEMORY_BITS ?= 4096

# Setup margin for placement in ps. Synthesis adds it to the setup
# uncertainty of spk.sdc, so every slack it reports is this much short of
# the slack at the plain constraint, and ends.rpt lists the ends below zero.
SYN_MARGIN ?= 100

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Units are read from every file of the RTL folder. The top is read from the
# file list of the large build.
SYN_UNITS := spk_gcm spk_key_store spk_rx_parser spk_rx_router spk_rx_stream \
             spk_tx_stream spk_dma spk_mmio spk_cfg spk_tdi spk_apb spk_msix_err spk_doe
SYN_TOP   := spk_top

SYN_UNIT_SOURCES := $(sort $(wildcard $(RTL_DIR)/*.v))
SYN_TOP_SOURCES   = $(filter-out +incdir+%,$(shell cat $(FILELIST_large)))
SYN_DEPS         := $(SYN_UNIT_SOURCES) $(wildcard $(RTL_DIR)/*.vh) $(SYN_DIR)/spk.sdc tools/synth.mk

# ----------------------------------------------------------------------------
# Platform
# ----------------------------------------------------------------------------
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LEF_DIR := $(FLOW_HOME)/platforms/asap7/lef

# The first library sets the time unit (ps), so the macros come last.
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/, \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

SYN_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
              fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
              fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
              fakeram_64x20 fakeram_64x22 fakeram_32x46 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LEFS       := $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef \
                  $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(addprefix $(SYN_LEF_DIR)/,$(addsuffix .lef,$(SYN_MACROS)))

# Cells that the platform keeps out of every netlist
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
# $(1) top module, $(2) sources, $(3) output folder
syn_script = \
  "set_thread_count $(SYN_THREADS)" \
  "read_liberty -dont_use {$(SYN_DONT_USE)} {$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)}" \
  "read_lef $(SYN_LEFS)" \
  "read_rtl -top $(1) -include $(RTL_DIR) -define SPK_MACROS $(2)" \
  "set_memory_limit $(SYN_MEMORY_BITS)" \
  "set_design_rules -same_polarity" \
  "set syn_margin $(SYN_MARGIN)" \
  "read_sdc $(SYN_DIR)/spk.sdc" \
  "synthesize" \
  "report_results > $(3)/results.rpt" \
  "report_checks -path_count 5 > $(3)/paths.rpt" \
  "report_checks -path_count 20000 -slack_max 0 -format end > $(3)/ends.rpt" \
  "report_estimate -path_count 4 > $(3)/estimate.rpt" \
  "report_memories > $(3)/memories.rpt" \
  "report_cell_usage > $(3)/cells.rpt" \
  "write_netlist $(3)/netlist.v"

# Slack of the layout estimate in ps, and 1 where the aim was relaxed
# because the clock is missed by far
syn_estimate = \
  sed -n -e 's/.*\[FLOW-040\].* is met with \(-*[0-9][0-9]*\) ps to spare.*/\1/p' \
         -e 's/.*\[FLOW-040\].* is missed by \([0-9][0-9]*\) ps.*/-\1/p' $(1)/synth.log > $(1)/estimate_slack; \
  grep -c '\[FLOW-042\]' $(1)/synth.log > $(1)/aim_relaxed

# A run that fails or times out leaves its exit code in status, so the
# report lists it with its error instead of leaving it out.
# $(1) top module, $(2) sources, $(3) output folder, $(4) time limit (s)
syn_run = \
  rm -rf $(3) && mkdir -p $(3) && \
  echo $(SYN_MARGIN) > $(3)/margin && \
  start=$$(date +%s) && \
  { timeout $(4) $(GATESYN) -e $(call syn_script,$(1),$(2),$(3)) > $(3)/synth.log 2>&1; \
    echo $$? > $(3)/status; } && \
  echo $$(( $$(date +%s) - start )) > $(3)/run_time && \
  { $(call syn_estimate,$(3)); true; } && \
  echo "synth $(1): exit $$(cat $(3)/status), $$(cat $(3)/run_time) s"

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth synth-units synth-top synth-report synth-models synth-ram-check synth-clean \
        $(addprefix synth-,$(SYN_UNITS))

# Each run takes SYN_THREADS cores, so the runs go one at a time.
.NOTPARALLEL: synth synth-units

synth: synth-units synth-top
	$(PYTHON) $(SYN_DIR)/timing_report.py $(SYN_BUILD) $(SYN_UNITS) $(SYN_TOP)

synth-units: $(addprefix synth-,$(SYN_UNITS))
synth-top: $(SYN_BUILD)/$(SYN_TOP)/status

synth-report:
	$(PYTHON) $(SYN_DIR)/timing_report.py $(SYN_BUILD) $(SYN_UNITS) $(SYN_TOP)

$(addprefix synth-,$(SYN_UNITS)): synth-%: $(SYN_BUILD)/%/status

$(addsuffix /status,$(addprefix $(SYN_BUILD)/,$(SYN_UNITS))): $(SYN_BUILD)/%/status: $(SYN_DEPS)
	@$(call syn_run,$*,$(SYN_UNIT_SOURCES),$(SYN_BUILD)/$*,$(SYN_TIMEOUT))

$(SYN_BUILD)/$(SYN_TOP)/status: $(SYN_DEPS) $(FILELIST_large)
	@$(call syn_run,$(SYN_TOP),$(SYN_TOP_SOURCES),$(SYN_BUILD)/$(SYN_TOP),$(SYN_TOP_TIMEOUT))

# ----------------------------------------------------------------------------
# Macro models
# ----------------------------------------------------------------------------
synth-models:
	$(PYTHON) $(SYN_DIR)/gen_ram_models.py > $(SYN_DIR)/spk_ram_models_asap7.v

# The wrappers on the macro models against plain arrays, for the RAM shapes
# of both builds. Each entry is one-port width, depth, then 1R1W width, depth.
SYN_RAM_SHAPES := 512:256:512:160 256:64:554:32 512:16:1024:8 128:128:256:160 \
                  512:32:273:32 40:3000:64:300 128:32:256:16 256:16:256:16

synth-ram-check:
	@mkdir -p $(SYN_BUILD)/ram_tiles
	@set -e; for shape in $(SYN_RAM_SHAPES); do \
	  set -- $$(echo $$shape | tr ':' ' '); \
	  dir=$(SYN_BUILD)/ram_tiles/$$1x$$2_$$3x$$4; rm -rf $$dir; \
	  { $(VERILATOR) --lint-only -Wall -DSPK_MACROS --top-module spk_ram_sp -GWIDTH=$$1 -GDEPTH=$$2 \
	      $(SYN_DIR)/spk_ram_models_asap7.v $(RTL_DIR)/spk_ram_sp.v && \
	    $(VERILATOR) --lint-only -Wall -DSPK_MACROS --top-module spk_ram_1r1w -GWIDTH=$$3 -GDEPTH=$$4 \
	      $(SYN_DIR)/spk_ram_models_asap7.v $(RTL_DIR)/spk_ram_1r1w.v; } > $$dir.lint 2>&1 || \
	    { cat $$dir.lint; exit 1; }; \
	  $(VERILATOR) --binary --timing -Wall -Wno-fatal -j 2 -DSPK_MACROS \
	    --top-module spk_ram_tiles_tb -GSP_WIDTH=$$1 -GSP_DEPTH=$$2 -GRW_WIDTH=$$3 -GRW_DEPTH=$$4 \
	    -Mdir $$dir $(SYN_DIR)/spk_ram_tiles_tb.sv $(SYN_DIR)/spk_ram_models_asap7.v \
	    $(RTL_DIR)/spk_ram_sp.v $(RTL_DIR)/spk_ram_1r1w.v > $$dir.log 2>&1 || { cat $$dir.log; exit 1; }; \
	  $$dir/Vspk_ram_tiles_tb +verilator+seed+1 > $$dir.run 2>&1 || { cat $$dir.run; exit 1; }; \
	  echo "$$shape: $$(grep RESULT $$dir.run)"; \
	done

synth-clean:
	rm -rf $(SYN_BUILD)
