# =============================================================================
# config.mk
# Layout flow settings of hep_top and its units on ASAP7
# =============================================================================

HEP_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HEP_BUILD  ?= default

# A unit (HEP_UNIT=stats for hep_stats) is laid out alone, at the size that
# its row below gives. Without HEP_UNIT the whole top is taken.
HEP_UNIT   ?=

export PLATFORM        = asap7
ifeq ($(HEP_UNIT),)
export DESIGN_NAME     = hep_top
export DESIGN_NICKNAME = hep_$(HEP_BUILD)
else
export DESIGN_NAME     = hep_$(HEP_UNIT)
export DESIGN_NICKNAME = hep_$(HEP_UNIT)
endif

# -----------------------------------------------------------------------------
# Units and their size parameters
# -----------------------------------------------------------------------------

# A unit too large for one layout gets a row here, with pairs of parameter
# name and value as VERILOG_TOP_PARAMS takes them. HEP_UNIT_PARAMS on the
# command line replaces the row. Units without a row are laid out at full
# size.
unit_params_acl         = NUM_RULES 16
unit_params_dma_rx      = CONTEXTS 8
unit_params_irq         = VFS 16
unit_params_classify    = MAP_VLANS 512
unit_params_port        = BLOCKS 16 FUNCS 16
unit_params_cpl_tracker = TX_TAGS 8 DESC_TAGS 16 WALK_TAGS 8 TX_LINES 32 FUNCS 16
unit_params_flow_table  = BUCKETS 32
unit_params_xlate       = WALKERS 4 WALK_CACHE 8 WAITERS 8 PIN_CTXS 4
unit_params_queue_mgr   = PAIRS 8 POOL_CHUNKS 256
unit_params_dma_tx      = CONTEXTS 4 CHUNKS 64 RINGS 4 PIN_IDS 16

HEP_UNIT_PARAMS ?= $(unit_params_$(HEP_UNIT))

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# Every file of rtl/hep.f, with nested -f lists followed and options dropped
hep_sources = $(shell cd $(HEP_ROOT) && expand() { \
  while read -r word path; do \
    case "$$word" in \
      ('' | '//'* | \#*) ;; \
      (-f | -F) expand < "$$path" ;; \
      ([-+]*) ;; \
      (*) echo "$(HEP_ROOT)/$$word" ;; \
    esac; \
  done; }; expand < rtl/hep.f)

export VERILOG_FILES   = $(hep_sources)
export VERILOG_DEFINES = -D HEP_MACROS
export SDC_FILE        = $(HEP_ROOT)/syn/constraints.sdc

ifneq ($(HEP_UNIT),)
export VERILOG_TOP_PARAMS = $(HEP_UNIT_PARAMS)
else ifeq ($(HEP_BUILD),lite)
export VERILOG_TOP_PARAMS = ACL_EN 0 PAGE_1G_EN 0
endif

# Flop arrays up to the flow table's 16,384 occupancy bits are intended, as in
# the synthesis of the whole design
export SYNTH_MEMORY_MAX_BITS = 16384

# -----------------------------------------------------------------------------
# RAM macros that the RAM wrappers can choose
# -----------------------------------------------------------------------------

HEP_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
             fakeram7_64x21 fakeram_512x8 fakeram_256x128 fakeram_256x64 \
             fakeram_64x22 fakeram_64x20 fakeram_32x46 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(HEP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(HEP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Each placed macro is moved by less than half a track, and V4 is blocked
# just inside its pin row, so that the router reaches its pins from outside
# (see the script)
export POST_MACRO_PLACE_TCL = $(HEP_ROOT)/syn/macro_align.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and run
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export NUM_CORES        ?= $(shell nproc)

# The queue manager holds 79 register-file macros, and with the settings
# above the strip beside its descriptor store could not be routed. Its die is
# larger, and each macro keeps a wider halo, so that the pins of neighbouring
# macros face channels the router can cross.
ifeq ($(HEP_UNIT),queue_mgr)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 6 4
endif

# Units have thousands of ports on a small die, so pins take every track
# rather than every second one
ifneq ($(HEP_UNIT),)
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
endif

# Hold repair in a unit aims 10 ps past zero. Detailed routing moves the
# repaired paths by a few picoseconds after the last repair, which otherwise
# leaves hold short at BC on paths that repair had only just met.
ifneq ($(HEP_UNIT),)
export HOLD_SLACK_MARGIN ?= 10
endif

# TX DMA aims 20 ps past zero. Its sender's paths into the beat queue met
# hold by 10 ps at the last repair and still came out 3 ps short at BC.
ifeq ($(HEP_UNIT),dma_tx)
export HOLD_SLACK_MARGIN = 20
endif

# These units take a second hold repair after clock tree synthesis, because
# the first stops at its buffer cap with thousands of ends still short of
# hold
ifneq ($(filter $(HEP_UNIT),parser classify port tlp_rx dma_tx),)
export POST_CTS_TCL = $(HEP_ROOT)/syn/hold_repair.tcl
endif

# A unit's reset is timed from clock tree synthesis on, once the flow has
# buffered it. Before that its fan-out of thousands of flops would swamp
# repair with a net that is not yet built.
ifneq ($(HEP_UNIT),)
export PRE_CTS_TCL = $(HEP_ROOT)/syn/reset_timing.tcl
endif

# Figures that syn/pnr_report.py reads
export POST_FINAL_REPORT_TCL = $(HEP_ROOT)/syn/signoff_checks.tcl
