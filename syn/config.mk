# Lockhart-HBMC flow configuration

# Take the top, the nickname and the flat source list from the caller
syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
rtl_dir := $(abspath $(syn_dir)/../rtl)

export PLATFORM        = asap7
export DESIGN_NAME     ?= lk_hbmc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export LK_SOURCE_LIST  ?= $(WORK_HOME)/sources.txt
export LK_INCLUDE_DIRS ?= $(rtl_dir)/common

export VERILOG_FILES        = $(strip $(file < $(LK_SOURCE_LIST)))
export VERILOG_INCLUDE_DIRS = $(LK_INCLUDE_DIRS)
export VERILOG_DEFINES      = -D SYNTHESIS
export VERILOG_TOP_PARAMS   ?=
export SDC_FILE             = $(syn_dir)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL ?= 0
export ABC_AREA           ?= 0
export ADDER_MAP_FILE     =
export TMPDIR             = /tmp
export NUM_CORES          ?= $(shell nproc)

# Register file macros behind lk_ram_1r1w, and the abstracts of blocks run on their own
export LK_BLOCK_LEFS   ?=
export LK_WC_MODELS    ?=
export LK_BC_MODELS    ?=
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(LK_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LK_WC_MODELS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LK_BC_MODELS)

# Floorplan
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export MACRO_PLACE_HALO  = 2 2

# Layout
export PLACE_DENSITY                ?= 0.60
export HOLD_SLACK_MARGIN            ?= 20
export SETUP_SLACK_MARGIN           ?= 0
export MAX_REPAIR_ANTENNAS_ITER_DRT ?= 5
export SKIP_INCREMENTAL_REPAIR      ?= 0

# Lay out the small units at 20% utilization. lk_power and lk_addr_map have a few hundred cells and
# need a core that the power grid can cover, and lk_refresh was measured at the same setting.
ifneq ($(filter lk_power lk_refresh lk_addr_map,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 20
endif

# Spread the PHY interface, whose 2,540 pins need a die perimeter of about 245 um
ifeq ($(DESIGN_NAME),lk_phy_if)
export CORE_UTILIZATION = 8
endif
