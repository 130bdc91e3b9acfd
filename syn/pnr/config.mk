# ============================================================================
# config.mk : layout settings of the key store, GCM and small top
# ============================================================================
# DESIGN_NICKNAME picks the layout. The netlist of synthesis comes in through
# SYNTH_NETLIST_FILES, and a macro layout gets its box name as DESIGN_NAME.
# PNR_BLOCK_RESULTS lists the result folders of the small top's macros.

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7

# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------
# Global routing ran out of tracks between the packed round-key register
# files with the platform's halo, so they keep a halo of 4 um on every side.
ifeq ($(DESIGN_NICKNAME),key_store)
export DESIGN_NAME      = spk_key_store
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 4 4
export RTLMP_ARGS       = -halo_width 4 -halo_height 4 -use_full_halo -target_util $(PLACE_DENSITY)
endif

# The small key store's 138 narrow RAM macros were packed against the die
# edges, where the port wires could not get past them. Each now keeps its
# whole halo on every side, which leaves channels between them.
ifeq ($(DESIGN_NICKNAME),key_store_small)
export DIE_AREA         = 0 0 212 384
export CORE_AREA        = 1.08 1.08 210.92 382.92
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 4 4
export RTLMP_ARGS       = -halo_width 4 -halo_height 4 -use_full_halo -target_util $(PLACE_DENSITY)
endif

# The power table's register files sit in a corner, and with the platform's
# narrow halo global routing ran out of tracks between them.
ifneq ($(filter gcm gcm_rx,$(DESIGN_NICKNAME)),)
export DIE_AREA         = 0 0 384 384
export CORE_AREA        = 1.08 1.08 382.92 382.92
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 10 10
endif

# The GCM's AES rounds and multiplier parts stay modules through layout, so
# the routed netlist can be proved equal to its RTL one module at a time.
ifneq ($(filter gcm gcm_rx,$(DESIGN_NICKNAME)),)
export OPENROAD_HIERARCHICAL = 1
endif

# The hard macros of the small top stay below M7, which the top's grid and
# its wires cross them on. Their key ports face each other across the top's
# channels, and the rest of their pins face the top's logic.
ifneq ($(filter gcm gcm_rx key_store_small,$(DESIGN_NICKNAME)),)
export MAX_ROUTING_LAYER    = M6
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)block_pins.tcl
endif

# The three blocks stand in a row along the bottom, the transmit GCM, the key
# store and the receive GCM, with 20 um channels between them. The logic and
# its RAM macros take the band above, and the ports its three outer edges.
# The die is sized from the blocks (2 x 384 x 384 and 212 x 384 um) and a
# band of 184 um, where the cells and RAM macros fill about half the rows.
ifeq ($(DESIGN_NICKNAME),top_small)
export DESIGN_NAME         = spk_top
export DIE_AREA            = 0 0 1024 570
export CORE_AREA           = 1.08 1.08 1022.92 568.92
export PLACE_DENSITY       = 0.55
export PDN_TCL             = $(PNR_CONFIG_DIR)pdn_top.tcl
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)top_small_macros.tcl
export PLACE_PINS_ARGS     = -exclude bottom:* -exclude left:0-400 -exclude right:0-400
endif

# The rest of the small build, unit by unit. Rows are filled to a quarter.
# The RAM macros keep the GCM's halo of 10 um. With 4 um the receive stream
# engine's register files stood in rows 8 um apart with their pins facing,
# and routing left 214 violations between them (1,243 with the halo on every
# side). The port clock has one latency for both corners, so every input
# that meets a register directly wants about 90 ps of hold buffers, which
# took more than the half of the cell count that the hold hook allows by
# default in the receive router.
PNR_UNIT_LAYOUTS = rx_parser rx_router rx_stream tx_stream dma mmio cfg tdi apb msix_err doe

ifneq ($(filter $(PNR_UNIT_LAYOUTS),$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION    = 25
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 10 10
export HOLD_BUFFER_PERCENT = 100
endif

# The receive stream engine's eight register files of 128 by 64 bits left
# 352 to 1,387 violations at their pins in a core filled to a quarter, with
# halos of 4 to 20 um. With the header arrays of its buffers it left 472 to
# 828 in cores filled to 12 or 15%, with the halo kept on every side or not,
# because the placer packed cells against the register files' pins at the
# common density. A core filled to 10% at a density of 0.45 routes clean.
ifeq ($(DESIGN_NICKNAME),rx_stream)
export CORE_UTILIZATION = 10
export PLACE_DENSITY    = 0.45
endif

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(PNR_CONFIG_DIR)spk_pnr.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
             fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram_64x20 fakeram_64x22 fakeram_32x46 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Abstracts of the small top's GCMs and key store. Each block's Liberty
# model is given to its own corner only.
PNR_BLOCK_LEFS   = $(foreach block,$(PNR_BLOCK_RESULTS),$(filter-out %.odb.lef,$(wildcard $(block)/*.lef)))
PNR_BLOCK_WC     = $(foreach block,$(PNR_BLOCK_RESULTS),$(wildcard $(block)/*_WC.lib))
PNR_BLOCK_BC     = $(foreach block,$(PNR_BLOCK_RESULTS),$(wildcard $(block)/*_BC.lib))
export ADDITIONAL_LEFS += $(PNR_BLOCK_LEFS)
export ADDITIONAL_GDS  += $(foreach block,$(PNR_BLOCK_RESULTS),$(block)/6_final.gds)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_BC)

# Hold is repaired to 20 ps past zero. Extraction after routing took the
# GCM's BC hold slack from the estimate's margin to -2.7 ps without it.
export HOLD_SLACK_MARGIN = 20

# Extraction after routing took 24 ps of BC hold from the repaired paths of
# the small key store, which left it at -3.7 ps with the common margin, and
# likewise -4.2 ps in the receive GCM.
ifneq ($(filter key_store_small gcm_rx,$(DESIGN_NICKNAME)),)
export HOLD_SLACK_MARGIN = 40
endif

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
# The resets are timed from clock tree synthesis on, once placement has
# buffered them.
export PRE_CTS_TCL           = $(PNR_CONFIG_DIR)time_resets.tcl
export POST_CTS_TCL          = $(PNR_CONFIG_DIR)repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)corner_report.tcl
