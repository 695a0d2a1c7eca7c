# Lockhart-HBMC flow configuration

# Take the top, the nickname and the flat source list from the caller
syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
rtl_dir := $(abspath $(syn_dir)/../rtl)
export LK_SYN_DIR := $(syn_dir)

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

# Place the 2 x 2 switch's 4,642 pins on a 124 um die, whose perimeter they need, with the cells at about
# a third of its core. The clock tree is built as for the PHY interface, because its latency decides the
# hold delay on every input and that delay sits on the setup paths from the inputs. The 8 x 8 switch is
# only synthesized, on a core sized by utilization.
ifeq ($(DESIGN_NICKNAME),lk_xbar_NUMPORTS2_NUMPCS2)
export CORE_UTILIZATION =
export DIE_AREA             = 0 0 124 124
export CORE_AREA            = 2 2 122 122
export CTS_BUF_LIST         = BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R
export CTS_CLUSTER_SIZE     = 20
export CTS_CLUSTER_DIAMETER = 20
else ifeq ($(DESIGN_NAME),lk_xbar)
export CORE_UTILIZATION = 14
endif

# Place the PHY interface's 2,540 pins on a 69 um die, whose perimeter they need, and its cells in a
# 35 um core at the centre, which shortens the clock tree. Every register fed straight from an input
# must add the tree's latency in hold delay, because the ports' minimum delay is 0 ps.
ifeq ($(DESIGN_NAME),lk_phy_if)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 69 69
export CORE_AREA        = 17 17 52 52

# Build the clock tree from BUFx12f and BUFx16f in clusters of 20 sinks, which lowers its latency
# at WC from 173 to 142 ps before hold repair
export CTS_BUF_LIST         = BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R
export CTS_CLUSTER_SIZE     = 20
export CTS_CLUSTER_DIAMETER = 20
endif

# The sub-units of the blocks that are laid out unit by unit, and lk_ras at the reduced build's size.
# Their ports mostly meet registers or cross the unit in a few gates, so they take the hold settings of
# the input-heavy units below. lk_ras is named by its run's nickname, so that the block of make synth
# keeps its mapping.
LK_SUB_UNITS = lk_sync_reset lk_pc_row lk_pc_ccol lk_pc_slot lk_pc_col lk_pc_merge lk_pc_pool lk_pc_rd \
  lk_pc_wds lk_pc_host_in lk_sched_age lk_sched_bank lk_sched_dir lk_sched_enq lk_sched_entry lk_sched_hazard \
  lk_sched_pick lk_ols_enc lk_ols_route_table lk_defect_boot lk_defect_fill lk_defect_pool \
  lk_defect_regs lk_defect_march_encode lk_defect_assign lk_defect_online lk_defect_xfer \
  lk_defect_march_store lk_defect_check lk_defect_score lk_ras_NUMPCS2

# Size the die of a unit whose pins need more perimeter than its cells give, about 34 pins per um of
# edge, and place its cells in a core at the centre sized for about 40% utilization. The short clock
# tree of a small core keeps the hold delay on the inputs low. Each entry is the die and the core edge.
LK_DIE_lk_ols_enc          = 200 92
LK_DIE_lk_ols_route_table  = 184 108
LK_DIE_lk_pc_rd            = 178 70
LK_DIE_lk_pc_col           = 64 32
LK_DIE_lk_sched_age        = 244 72
LK_DIE_lk_sched_dir        = 260 70
LK_DIE_lk_sched_hazard     = 138 42
LK_DIE_lk_defect_xfer      = 248 108
LK_DIE_lk_defect_regs      = 68 56
LK_DIE_lk_defect_fill      = 26 20
LK_DIE_lk_sync_reset       = 12 8
lk_die = $(LK_DIE_$(DESIGN_NICKNAME))
ifneq ($(lk_die),)
lk_die_edge  := $(word 1,$(lk_die))
lk_core_low  := $(shell echo $$(( ($(word 1,$(lk_die)) - $(word 2,$(lk_die))) / 2 )))
lk_core_high := $(shell echo $$(( $(lk_core_low) + $(word 2,$(lk_die)) )))
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 $(lk_die_edge) $(lk_die_edge)
export CORE_AREA = $(lk_core_low) $(lk_core_low) $(lk_core_high) $(lk_core_high)
endif

# Let the hold repair at the clock tree add buffers past the resizer's limit of 20% of the instances
# in the units where most registers or register-file write ports take an input directly, because each
# of those needs at least one hold buffer and the stock repair stops with RSZ-0060 before it is done
ifneq ($(filter lk_axi_rob lk_axi_wr_data lk_phy_if lk_ras_suspect_pc lk_xbar $(LK_SUB_UNITS),$(DESIGN_NAME) $(DESIGN_NICKNAME)),)
export PRE_CTS_TCL = $(syn_dir)/lk_cts_hold.tcl
endif

# Allow the hold buffers (HB1xp67 to HB4xp67) in the units whose registers take hundreds of inputs
# directly, which the platform's ban of every xp cell also removes. Against the 0 ps minimum input
# delay, each such register needs the clock tree's latency in added delay. One HB4xp67 gives about
# three times the delay of BUFx2, so the hold repair stays within its buffer limit in lk_ras_log.
ifneq ($(filter lk_axi_rob lk_axi_wr_data lk_phy_if lk_ras_log lk_ras_suspect_pc lk_xbar $(LK_SUB_UNITS),$(DESIGN_NAME) $(DESIGN_NICKNAME)),)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2*_ASAP7* *xp33*_ASAP7* *xp5*_ASAP7* *xp75*_ASAP7* \
  INVxp67* NAND2xp67* NOR2xp67* AOI31xp67* OAI31xp67* SDF* ICG*
endif
