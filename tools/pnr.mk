# ============================================================================
# pnr.mk : synthesis, layout and equivalence of the layouts
# ============================================================================

PNR_DIR     ?= syn/pnr
PNR_BUILD   ?= $(BUILD_DIR)/pnr
PNR_CORES   ?= $(CORES)
PNR_TIMEOUT ?= 7200
EQ_TIMEOUT  ?= 1800
LAYPNR_EXE  ?= $(shell command -v $(LAYPNR))

# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------
# The key store is laid out whole as in the large build. The GCM datapath is
# laid out whole at the small build's size, once for each direction, since
# the receive GCM hashes its input two cycles early. The small key store and
# both GCMs are the hard macros of the small top.
#
# The whole small top does not meet its clock on these blocks (README), so
# make pnr lays out the rest of the small build unit by unit, each unit at the
# small build's parameters. The small top itself is laid out by name only
# (make pnr-top_small). top_units is the small top synthesized with every
# unit and block as a box, the glue that joins the laid out netlists in the
# gate-level checks.
PNR_MACRO_LAYOUTS := gcm gcm_rx key_store_small
PNR_UNIT_LAYOUTS  := rx_parser rx_router rx_stream tx_stream dma mmio cfg tdi apb msix_err doe
PNR_LAYOUTS       := key_store $(PNR_MACRO_LAYOUTS) $(PNR_UNIT_LAYOUTS)
PNR_SYNTH_ONLY    := top_units
PNR_ALL_LAYOUTS   := $(PNR_LAYOUTS) top_small $(PNR_SYNTH_ONLY)

PNR_TOP_key_store       := spk_key_store
PNR_TOP_gcm             := spk_gcm
PNR_TOP_gcm_rx          := spk_gcm
PNR_TOP_key_store_small := spk_key_store
PNR_TOP_top_small       := spk_top
PNR_TOP_top_units       := spk_top
$(foreach unit,$(PNR_UNIT_LAYOUTS),$(eval PNR_TOP_$(unit) := spk_$(unit)))

PNR_PARAMS_gcm    := HASH_INPUT=0
PNR_PARAMS_gcm_rx := HASH_INPUT=1

PNR_BLACKBOXES_top_small := spk_gcm spk_key_store
PNR_BLACKBOXES_top_units := spk_gcm spk_key_store $(addprefix spk_,$(PNR_UNIT_LAYOUTS))

# The whole GCM does not fit one equivalence job in the machine's memory, so
# its AES rounds and GF(2^128) multiplier parts are kept as modules through
# synthesis and layout. Each is proved once against its RTL, and the rest of
# the GCM with them as boxes.
PNR_UNITS_gcm    := spk_aes_round spk_gf128_mul_part spk_gf128_reduce
PNR_UNITS_gcm_rx := $(PNR_UNITS_gcm)

PNR_INSTANCE_gcm             := u_gcm_tx
PNR_INSTANCE_gcm_rx          := u_gcm_rx
PNR_INSTANCE_key_store_small := u_key_store
$(foreach unit,$(PNR_UNIT_LAYOUTS),$(eval PNR_INSTANCE_$(unit) := u_$(unit)))

PNR_DEFINES_key_store       := SPK_MACROS
PNR_DEFINES_gcm             := SPK_MACROS SPK_SMALL
PNR_DEFINES_gcm_rx          := SPK_MACROS SPK_SMALL
PNR_DEFINES_key_store_small := SPK_MACROS SPK_SMALL
PNR_DEFINES_top_small       := SPK_MACROS SPK_SMALL
PNR_DEFINES_top_units       := SPK_MACROS SPK_SMALL
$(foreach unit,$(PNR_UNIT_LAYOUTS),$(eval PNR_DEFINES_$(unit) := SPK_MACROS SPK_SMALL))

PNR_SOURCES_key_store        = $(SYN_UNIT_SOURCES)
PNR_SOURCES_gcm              = $(SYN_UNIT_SOURCES)
PNR_SOURCES_gcm_rx           = $(SYN_UNIT_SOURCES)
PNR_SOURCES_key_store_small  = $(SYN_UNIT_SOURCES)
PNR_SOURCES_top_small        = $(filter-out +incdir+% +define+%,$(shell cat $(FILELIST_small)))
PNR_SOURCES_top_units        = $(PNR_SOURCES_top_small)
$(foreach unit,$(PNR_UNIT_LAYOUTS),$(eval PNR_SOURCES_$(unit) = $$(SYN_UNIT_SOURCES)))

# Each layout is made again only when the RTL of its own hierarchy changes,
# because a layout of the small top's blocks takes most of an hour. Before
# each synthesis, the files of the modules in the layout's elaborated
# hierarchy are written to rtl.d beside it, which the next make reads, so a
# leaf module shared by several blocks remakes each of them. Where the
# hierarchy cannot be read, rtl.d names every RTL file. The small top and its
# glue depend on every file. A change of this file or of the layout settings
# of one layout takes make pnr-clean.
PNR_SYN_DEPS_top_small := $(SYN_UNIT_SOURCES) $(FILELIST_small)
PNR_SYN_DEPS_top_units := $(SYN_UNIT_SOURCES) $(FILELIST_small)

-include $(wildcard $(PNR_BUILD)/*/rtl.d)

# $(1) layout, $(2) layout folder
pnr_deps_run = \
  $(PYTHON) $(PNR_DIR)/hier_deps.py --top $(PNR_TOP_$(1)) --target $(2)/synth/status --out $(2)/rtl.d \
    --include $(RTL_DIR) $(addprefix --define ,$(filter-out SPK_MACROS,$(PNR_DEFINES_$(1)))) \
    $(addprefix --param ,$(PNR_PARAMS_$(1))) $(SYN_UNIT_SOURCES) > $(2)/rtl.log 2>&1 || \
  { echo "pnr synth $(1): hierarchy not read, every RTL file taken ($(2)/rtl.log)"; \
    printf '%s: %s\n' $(2)/synth/status "$(SYN_UNIT_SOURCES)" > $(2)/rtl.d; }

# The RTL beside the unit netlists in the gate-level stream test
PNR_RTL_blocks := $(wildcard $(addprefix $(RTL_DIR)/,spk_gcm*.v spk_aes_*.v spk_gf128_*.v spk_ram_*.v spk_key_*.v))

PNR_SYN_DEPS  := $(wildcard $(RTL_DIR)/*.vh) $(PNR_DIR)/spk_pnr.sdc
PNR_FLOW_DEPS := $(PNR_DIR)/config.mk $(PNR_DIR)/time_resets.tcl $(PNR_DIR)/repair_hold.tcl \
                 $(PNR_DIR)/corner_report.tcl tools/pnr_align.tcl
PNR_FLOW_DEPS_top_small := $(PNR_DIR)/pdn_top.tcl $(wildcard $(PNR_DIR)/top_small*)
$(foreach layout,$(PNR_MACRO_LAYOUTS),$(eval PNR_FLOW_DEPS_$(layout) := $(PNR_DIR)/block_pins.tcl))

# ----------------------------------------------------------------------------
# Names of the hard macros
# ----------------------------------------------------------------------------
# The two GCMs of the small top differ only in a parameter, so their boxes
# are named by parameter set (spk_gcm__<hash>). Each macro layout takes the
# name that its instance has in the small top's reference.
PNR_BOXES := $(PNR_BUILD)/boxes

pnr_box_script = \
  "read_liberty -dont_use {$(SYN_DONT_USE)} {$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)}" \
  "read_rtl -top $(PNR_TOP_top_small) -include $(RTL_DIR) $(addprefix -define ,$(PNR_DEFINES_top_small)) -boxes_by_parameters $(addprefix -blackbox ,$(PNR_BLACKBOXES_top_small)) $(PNR_SOURCES_top_small)" \
  "write_reference $(PNR_BOXES)/ref.v"

# The names are written again only when they change, so a change of the
# top's RTL leaves the macro layouts as they are.
$(PNR_BOXES)/names: $(PNR_SYN_DEPS) $(SYN_UNIT_SOURCES) $(FILELIST_small)
	@mkdir -p $(PNR_BOXES) && rm -f $(PNR_BOXES)/ref.v $@.new
	@$(GATESYN) -e $(call pnr_box_script) > $(PNR_BOXES)/ref.log 2>&1 || { tail -20 $(PNR_BOXES)/ref.log; exit 1; }
	@sed -n 's/^ *\([A-Za-z0-9_]*__[0-9a-f]*\) \(u_[A-Za-z0-9_]*\) (.*/\2 \1/p' $(PNR_BOXES)/ref.v > $@.new
	@for instance in $(foreach layout,$(PNR_MACRO_LAYOUTS),$(PNR_INSTANCE_$(layout))); do \
	  grep -q "^$$instance " $@.new || { echo "no box for $$instance in $(PNR_BOXES)/ref.v"; exit 1; }; \
	done
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

# The units take their box names from the reference of top_units, written
# again only when they change. A unit without parameters keeps its name.
PNR_UNIT_BOXES := $(PNR_BUILD)/top_units/names

$(PNR_UNIT_BOXES): $(PNR_BUILD)/top_units/synth/status
	@rm -f $@.new
	@test "$$(cat $<)" = 0 || { echo "pnr synth top_units: no reference"; exit 1; }
	@sed -n 's/^ *\(spk_[A-Za-z0-9_]*\) \(u_[A-Za-z0-9_]*\) (.*/\2 \1/p' $(PNR_BUILD)/top_units/synth/ref.v > $@.new
	@for instance in $(foreach layout,$(PNR_MACRO_LAYOUTS) $(PNR_UNIT_LAYOUTS),$(PNR_INSTANCE_$(layout))); do \
	  grep -q "^$$instance " $@.new || { echo "no box for $$instance in $(PNR_BUILD)/top_units/synth/ref.v"; exit 1; }; \
	done
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

PNR_NAMES = $(if $(filter $(PNR_UNIT_LAYOUTS),$(1)),$(PNR_UNIT_BOXES),$(PNR_BOXES)/names)

# $(1) layout
pnr_design_name = $(if $(PNR_INSTANCE_$(1)),$$(sed -n 's/^$(PNR_INSTANCE_$(1)) //p' $(call PNR_NAMES,$(1))),$(PNR_TOP_$(1)))

# The netlist of a macro layout under its box name
# $(1) layout, $(2) synthesis folder
pnr_name_run = \
  design=$(call pnr_design_name,$(1)) && test -n "$$design" && \
  sed 's/^module $(PNR_TOP_$(1))(/module '$$design'(/' $(2)/netlist.v > $(2)/named.v && \
  $(if $(PNR_UNITS_$(1)),$(call pnr_split,$(2)/named.v,$(2),$(PNR_UNITS_$(1))) &&) \
  echo $$design > $(2)/design_name

# ----------------------------------------------------------------------------
# Synthesis for layout
# ----------------------------------------------------------------------------
# The reference for the equivalence check is written from the same reading
# of the RTL, and the stages of synthesis are kept as hints for it. Macros
# that nothing reads are kept (the GCM's power table has four), because the
# reference keeps every box and the check pairs them one to one.
# $(1) layout, $(2) output folder
pnr_syn_script = \
  "set_thread_count $(PNR_CORES)" \
  "read_liberty -dont_use {$(SYN_DONT_USE)} {$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)}" \
  "read_lef $(SYN_LEFS)" \
  "read_rtl -top $(PNR_TOP_$(1)) -include $(RTL_DIR) $(addprefix -define ,$(PNR_DEFINES_$(1))) $(addprefix -parameter ,$(PNR_PARAMS_$(1))) $(if $(PNR_BLACKBOXES_$(1)),-boxes_by_parameters) $(addprefix -blackbox ,$(PNR_BLACKBOXES_$(1))) $(PNR_SOURCES_$(1))" \
  $(if $(PNR_UNITS_$(1)),"set_keep_hierarchy -ports $(PNR_UNITS_$(1))") \
  "set_memory_limit $(SYN_MEMORY_BITS)" \
  "set_design_rules -same_polarity -keep_macros" \
  "read_sdc $(PNR_DIR)/spk_pnr.sdc" \
  $(if $(PNR_UNITS_$(1)),,"write_reference -findings $(2)/ref.found $(2)/ref.v") \
  "synthesize -stages $(2)/stages" \
  "report_results > $(2)/results.rpt" \
  "report_checks -path_count 5 > $(2)/paths.rpt" \
  "report_memories > $(2)/memories.rpt" \
  "report_cell_usage > $(2)/cells.rpt" \
  "write_netlist $(2)/netlist.v"

# The reference of a layout with units has them as boxes, and each unit has
# a reference of its own.
# $(1) layout, $(2) top, $(3) boxes, $(4) reference, $(5) parameters
pnr_ref_script = \
  "read_liberty -dont_use {$(SYN_DONT_USE)} {$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)}" \
  "read_rtl -top $(2) -include $(RTL_DIR) $(addprefix -define ,$(PNR_DEFINES_$(1))) $(addprefix -parameter ,$(5)) $(addprefix -blackbox ,$(3)) $(PNR_SOURCES_$(1))" \
  "write_reference -findings $(basename $(4)).found $(4)"

# $(1) layout, $(2) output folder
pnr_ref_run = \
  $(GATESYN) -e $(call pnr_ref_script,$(1),$(PNR_TOP_$(1)),$(PNR_UNITS_$(1)),$(2)/ref.v,$(PNR_PARAMS_$(1))) > $(2)/ref.log 2>&1 \
  $(foreach unit,$(PNR_UNITS_$(1)),&& mkdir -p $(2)/units/$(unit) && \
    $(GATESYN) -e $(call pnr_ref_script,$(1),$(unit),,$(2)/units/$(unit)/ref.v) >> $(2)/ref.log 2>&1)

# $(1) layout, $(2) output folder
pnr_syn_run = \
  rm -rf $(2) && mkdir -p $(2) && \
  $(call pnr_deps_run,$(1),$(patsubst %/,%,$(dir $(2)))) && \
  { timeout $(SYN_TOP_TIMEOUT) $(GATESYN) -e $(call pnr_syn_script,$(1),$(2)) > $(2)/synth.log 2>&1 \
    $(if $(PNR_UNITS_$(1)),&& $(call pnr_ref_run,$(1),$(2))); \
    echo $$? > $(2)/status; } && \
  echo "pnr synth $(1): exit $$(cat $(2)/status)"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The stock flow runs on the router with the netlist of synthesis. Make's
# own variables are cleared, so the flow's make takes no job server. The
# virtual clock of the port delays follows the clock tree's arrival at the
# registers from the floorplan on. A macro layout renames its netlist to its
# box name and ends with its abstract, the LEF and one Liberty model a corner.
PNR_RESULTS = $(1)/flow/results/asap7/$(2)/base

# $(1) layout
pnr_flow_goals = finish $(if $(PNR_INSTANCE_$(1)),generate_abstract)
pnr_flow_blocks = $(if $(filter top_small,$(1)),$(foreach layout,$(PNR_MACRO_LAYOUTS),$(abspath $(call PNR_RESULTS,$(PNR_BUILD)/$(layout),$(layout)))))

# $(1) layout, $(2) layout folder
pnr_flow_run = \
  rm -rf $(2)/flow && mkdir -p $(2)/flow && \
  design=$$(cat $(2)/synth/design_name 2> /dev/null); \
  start=$$(date +%s) && \
  { timeout $(PNR_TIMEOUT) env MAKEFLAGS= MAKELEVEL= MFLAGS= \
      make -f $(FLOW_HOME)/Makefile \
        DESIGN_CONFIG=$(abspath $(PNR_DIR)/config.mk) \
        DESIGN_NICKNAME=$(1) \
        DESIGN_NAME=$$design \
        SYNTH_NETLIST_FILES=$(abspath $(2)/synth/named.v) \
        PNR_BLOCK_RESULTS="$(call pnr_flow_blocks,$(1))" \
        WORK_HOME=$(abspath $(2)/flow) \
        OPENROAD_EXE=$(LAYPNR_EXE) \
        NUM_CORES=$(PNR_CORES) \
        PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) \
        $(call pnr_flow_goals,$(1)) > $(2)/flow.log 2>&1; \
    echo $$? > $(2)/flow/status; } && \
  echo $$(( $$(date +%s) - start )) > $(2)/flow/run_time && \
  echo "pnr layout $(1): exit $$(cat $(2)/flow/status), $$(cat $(2)/flow/run_time) s"

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# The routed netlist is proved equal to the RTL in two steps through the
# netlist of synthesis: the RTL against that netlist with the stages of
# synthesis as hints, then that netlist against the routed one. Each step
# only lets the second design stand for the first (mode replace), so the two
# together prove the routed netlist against the RTL. The first step is the
# long one and starts as soon as synthesis ends, beside the layout.
# The checker refuses inputs in its own folder and paths through links, so
# it runs in the layout folder on copies one folder below.
PNR_EQ_LIBS    = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_EQ_THREADS ?= $(PNR_CORES)
PNR_EQ_MEMORY  ?= 8

# A layout with units is proved in parts: the top with the units as boxes,
# then each unit once.
# $(1) layout
pnr_eq_parts = $(if $(PNR_UNITS_$(1)),top $(PNR_UNITS_$(1)),whole)

# $(1) folder, $(2) whole netlist, $(3) part
pnr_part_file  = $(if $(filter whole,$(3)),$(1)/$(2),$(if $(filter top,$(3)),$(1)/top.v,$(1)/units/$(3)/netlist.v))
pnr_part_boxes = $(if $(filter whole top,$(1)),synth/ref.v.boxes,synth/units/$(1)/ref.v.boxes)
pnr_part_ref   = $(if $(filter whole top,$(1)),synth/ref.v,synth/units/$(1)/ref.v)
pnr_part_top   = $(if $(filter whole top,$(1)),$$design,$(1))

# The top of a netlist without its units, and each unit alone
# $(1) netlist, $(2) folder, $(3) units
pnr_split = \
  mkdir -p $(addprefix $(2)/units/,$(3)) && \
  awk -v units='$(3)' -v folder='$(2)' ' \
    BEGIN { count = split(units, list, " "); for (i = 1; i <= count; i++) unit[list[i]] = 1; out = folder "/top.v" } \
    $$1 == "module" { name = $$2; sub(/\(.*/, "", name); if (name in unit) out = folder "/units/" name "/netlist.v" } \
    { print > out } \
    $$1 == "endmodule" { out = folder "/top.v" }' $(1)

# The units are logic alone and have no clock.
# $(1) golden and its top, $(2) candidate and its top, $(3) boxes, $(4) report folder, $(5) part
pnr_eq_common = \
  "input_paths:" \
  "  - ['$(word 1,$(1))', '$(3)']" \
  "  - ['$(word 1,$(2))', '$(3)']" \
  "verilog_design1_top: '$(word 2,$(1))'" \
  "verilog_design2_top: '$(word 2,$(2))'" \
  "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(PNR_EQ_LIBS),'$(abspath $(lib))')))]" \
  "mode: replace" \
  $(if $(filter whole top,$(5)),"clock: ['clk']") \
  "budget_wall_s: $(EQ_TIMEOUT)" \
  "budget_rss_gb: $(PNR_EQ_MEMORY)" \
  "threads: $(PNR_EQ_THREADS)" \
  "report_json: '$(4)/report.json'" \
  "log_file: '$(4)/eqcheck.log'"

# $(1) layout, $(2) part
pnr_eq_synth_job = \
  $(call pnr_eq_common,$(call pnr_part_ref,$(2)) $(if $(filter whole top,$(2)),$(PNR_TOP_$(1)),$(2)),$(call pnr_part_file,synth,named.v,$(2)) $(call pnr_part_top,$(2)),$(call pnr_part_boxes,$(2)),eq/synth/$(2),$(2)) \
  "golden_x: free" \
  "coarse_cells: true" \
  $(if $(filter whole top,$(2)),"hints: ['synth/stages']")

# $(1) layout, $(2) part
pnr_eq_route_job = \
  $(call pnr_eq_common,$(call pnr_part_file,synth,named.v,$(2)) $(call pnr_part_top,$(2)),$(call pnr_part_file,routed,netlist.v,$(2)) $(call pnr_part_top,$(2)),$(call pnr_part_boxes,$(2)),eq/route/$(2),$(2))

# $(1) job, $(2) layout folder, $(3) report folder
pnr_eq_step = \
  mkdir -p $(2)/eq/$(3) && \
  design=$$(cat $(2)/synth/design_name) && \
  printf '%s\n' $(1) > $(2)/eq/$(3)/job.yaml && \
  ( cd $(2) && start=$$(date +%s) && \
    timeout $$(( $(EQ_TIMEOUT) + 300 )) $(EQCHECK) --config eq/$(3)/job.yaml > eq/$(3)/run.log 2>&1; \
    echo $$? > eq/$(3)/status; echo $$(( $$(date +%s) - start )) > eq/$(3)/run_time )

# The first part that fails gives the step its status
# $(1) layout, $(2) layout folder, $(3) step
pnr_eq_gather = \
  status=0; total=0; \
  for part in $(call pnr_eq_parts,$(1)); do \
    part_status=$$(cat $(2)/eq/$(3)/$$part/status 2> /dev/null || echo missing); \
    total=$$(( total + $$(cat $(2)/eq/$(3)/$$part/run_time 2> /dev/null || echo 0) )); \
    echo "pnr equivalence $(1), $(3) $$part: $$part_status"; \
    if test "$$status" = 0 && test "$$part_status" != 0; then status=$$part_status; fi; \
  done; \
  echo $$status > $(2)/eq/$(3)/status; echo $$total > $(2)/eq/$(3)/run_time

# $(1) layout, $(2) layout folder
pnr_eq_synth_run = \
  rm -rf $(2)/eq/synth && mkdir -p $(2)/eq/synth && \
  if test -s $(2)/synth/design_name; then \
    $(foreach part,$(call pnr_eq_parts,$(1)),$(call pnr_eq_step,$(call pnr_eq_synth_job,$(1),$(part)),$(2),synth/$(part));) \
    true; \
  fi; \
  $(call pnr_eq_gather,$(1),$(2),synth)

# The whole check passes only where both steps exit 0
# $(1) layout, $(2) layout folder
pnr_eq_run = \
  rm -rf $(2)/eq/route $(2)/routed $(2)/eq/status && mkdir -p $(2)/eq/route $(2)/routed && \
  if cp $(call PNR_RESULTS,$(2),$(1))/6_final.v $(2)/routed/netlist.v; then \
    $(if $(PNR_UNITS_$(1)),$(call pnr_split,$(2)/routed/netlist.v,$(2)/routed,$(PNR_UNITS_$(1))) &&) \
    $(foreach part,$(call pnr_eq_parts,$(1)),$(call pnr_eq_step,$(call pnr_eq_route_job,$(1),$(part)),$(2),route/$(part));) \
    true; \
  fi; \
  $(call pnr_eq_gather,$(1),$(2),route); \
  synth=$$(cat $(2)/eq/synth/status) && route=$$(cat $(2)/eq/route/status) && \
  if test "$$synth" != 0; then echo "$$synth" > $(2)/eq/status; else echo "$$route" > $(2)/eq/status; fi; \
  echo "pnr equivalence $(1), whole: $$(cat $(2)/eq/status)"

comma := ,
space := $(subst ,, )

# ----------------------------------------------------------------------------
# Gate level
# ----------------------------------------------------------------------------
# The laid out netlists of the units and blocks, joined by the glue of
# top_units, on the platform's cell models and the RAM macro models. Cell
# delays and timing checks are off, so the netlist runs as a zero-delay model
# from unknown register values.
PNR_GATE_CELL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_GATE_CELLS      := $(SYN_DIR)/spk_ram_models_asap7.v \
                       $(wildcard $(PNR_GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(PNR_GATE_CELL_DIR)/empty.v
PNR_GATE_UNITS      := $(foreach layout,$(PNR_UNIT_LAYOUTS),$(PNR_BUILD)/$(layout)/synth/named.v)
PNR_GATE_BLOCKS     := $(foreach layout,$(PNR_MACRO_LAYOUTS),$(PNR_BUILD)/$(layout)/synth/named.v)
PNR_GATE_NETLISTS   := $(PNR_BUILD)/top_units/synth/netlist.v $(PNR_GATE_UNITS) $(PNR_GATE_BLOCKS)
PNR_GATE_FILES      := $(PNR_GATE_NETLISTS) $(PNR_GATE_CELLS)
PNR_GATE_DEPS       := $(PNR_BUILD)/top_units/synth/status $(PNR_GATE_UNITS) $(PNR_GATE_BLOCKS)

# The units' netlists with the GCMs and the key store as RTL behind their box
# names. The stream test runs on them, because the whole netlist under the
# testbench's model bridge needs more memory than the machine has.
PNR_GATE_SHIMS      := $(PNR_BUILD)/top_units/synth/box_shims.v
PNR_GATE_TOP_FILES  := $(PNR_BUILD)/top_units/synth/netlist.v $(PNR_GATE_UNITS) $(PNR_GATE_SHIMS) \
                       $(PNR_RTL_blocks) $(PNR_GATE_CELLS)
PNR_GATE_TOP_DEPS   := $(PNR_BUILD)/top_units/synth/status $(PNR_GATE_UNITS) $(PNR_GATE_SHIMS) $(PNR_RTL_blocks)

$(PNR_GATE_SHIMS): $(PNR_BUILD)/top_units/synth/status $(PNR_DIR)/box_shims.py
	$(PYTHON) $(PNR_DIR)/box_shims.py $(PNR_BUILD)/top_units/synth/ref.v.boxes $@ $(PNR_BLACKBOXES_top_small)
PNR_GATE_SIM_FLAGS := -nospecify --timescale 1ns/1ps

# Exit status of each gate-level test (dv/top/top.mk)
PNR_GATE_TESTS  := top-stream-gate top-reset-gate
PNR_GATE_STATUS := $(foreach test,$(PNR_GATE_TESTS),$(BUILD_DIR)/top/gate/$(test).status)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: pnr pnr-report pnr-clean $(addprefix pnr-,$(PNR_LAYOUTS) top_small)

# Each layout takes PNR_CORES cores, so the layouts run one at a time. A
# failed step leaves its status for the report, so every layout is run
# before make pnr fails.
.NOTPARALLEL: pnr

PNR_REPORT_ARGS = $(addprefix --gate ,$(PNR_GATE_STATUS)) $(addprefix --synth ,$(addprefix $(PNR_BUILD)/,$(PNR_SYNTH_ONLY))) \
                  $(addprefix $(PNR_BUILD)/,$(PNR_LAYOUTS))

pnr: $(addprefix $(PNR_BUILD)/,$(addsuffix /eq/status,$(PNR_LAYOUTS))) \
     $(addprefix $(PNR_BUILD)/,$(addsuffix /eq/synth/status,$(PNR_SYNTH_ONLY))) $(PNR_GATE_STATUS)
	$(PYTHON) $(PNR_DIR)/pnr_report.py $(PNR_REPORT_ARGS)

$(addprefix pnr-,$(PNR_LAYOUTS) top_small): pnr-%: $(PNR_BUILD)/%/eq/status
	$(PYTHON) $(PNR_DIR)/pnr_report.py $(PNR_BUILD)/$*

pnr-report:
	$(PYTHON) $(PNR_DIR)/pnr_report.py $(PNR_REPORT_ARGS)

$(foreach layout,$(PNR_ALL_LAYOUTS),$(eval $(PNR_BUILD)/$(layout)/synth/status: $(PNR_SYN_DEPS_$(layout))))
$(foreach layout,$(PNR_ALL_LAYOUTS),$(eval $(PNR_BUILD)/$(layout)/flow/status: $(PNR_FLOW_DEPS_$(layout))))
$(foreach layout,$(PNR_ALL_LAYOUTS),$(eval $(PNR_BUILD)/$(layout)/synth/named.v: $(call PNR_NAMES,$(layout))))

$(addprefix $(PNR_BUILD)/,$(addsuffix /synth/status,$(PNR_ALL_LAYOUTS))): $(PNR_BUILD)/%/synth/status: $(PNR_SYN_DEPS)
	@$(call pnr_syn_run,$*,$(PNR_BUILD)/$*/synth)

$(addprefix $(PNR_BUILD)/,$(addsuffix /synth/named.v,$(PNR_ALL_LAYOUTS))): $(PNR_BUILD)/%/synth/named.v: $(PNR_BUILD)/%/synth/status
	@rm -f $@ $(PNR_BUILD)/$*/synth/design_name
	@{ test "$$(cat $(PNR_BUILD)/$*/synth/status)" = 0 && $(call pnr_name_run,$*,$(PNR_BUILD)/$*/synth); } || \
	  { echo "pnr synth $*: no netlist"; touch $@; }

$(addprefix $(PNR_BUILD)/,$(addsuffix /flow/status,$(PNR_LAYOUTS) top_small)): $(PNR_BUILD)/%/flow/status: $(PNR_BUILD)/%/synth/named.v $(PNR_FLOW_DEPS)
	@$(call pnr_flow_run,$*,$(PNR_BUILD)/$*)

# The small top is laid out on the abstracts of its macros
$(PNR_BUILD)/top_small/flow/status: $(addprefix $(PNR_BUILD)/,$(addsuffix /flow/status,$(PNR_MACRO_LAYOUTS)))

$(addprefix $(PNR_BUILD)/,$(addsuffix /eq/synth/status,$(PNR_ALL_LAYOUTS))): $(PNR_BUILD)/%/eq/synth/status: $(PNR_BUILD)/%/synth/named.v
	@$(call pnr_eq_synth_run,$*,$(PNR_BUILD)/$*)

$(addprefix $(PNR_BUILD)/,$(addsuffix /eq/status,$(PNR_LAYOUTS) top_small)): $(PNR_BUILD)/%/eq/status: $(PNR_BUILD)/%/flow/status $(PNR_BUILD)/%/eq/synth/status
	@$(call pnr_eq_run,$*,$(PNR_BUILD)/$*)

pnr-clean:
	rm -rf $(PNR_BUILD)
