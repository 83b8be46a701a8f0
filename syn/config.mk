# =============================================================================
# config.mk : layout settings for ASAP7, reduced build
# =============================================================================

# The gate netlist comes from synthesis (SYNTH_NETLIST_FILES on the command
# line), so the flow's own synthesis only copies it. A unit laid out alone
# sets DESIGN_NAME and DESIGN_NICKNAME on the command line.

export DESIGN_NAME     = thc_top
export DESIGN_NICKNAME = thc_top_reduced
export PLATFORM        = asap7

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(THC_ROOT)/syn/thc_top.sdc

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------

# the tiles that the RAM wrappers place in the reduced build
THC_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 \
             fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(THC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(THC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# Macros are fixed in columns by a script, so the automatic placer has none
# left to place and the step ends at once.
export MACRO_PLACEMENT_TCL = $(THC_ROOT)/syn/pnr_macros.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# The macros have one Liberty view each, read at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Timed and routability-driven placement, and a second setup and hold repair
# on the global routes. The port clock takes its early latency from the fast
# corner and its late one from the slow corner, so the short paths at the
# ports need many hold buffers, more than the repair after the clock tree
# adds on its own.
export GPL_TIMING_DRIVEN       = 1
export GPL_ROUTABILITY_DRIVEN  = 1
export SKIP_INCREMENTAL_REPAIR = 0

# The last repair runs on the global routes, and on the routed wires hold
# ended a few picoseconds either side of zero, so it is repaired to 10 ps.
export HOLD_SLACK_MARGIN = 10

# Recovery and removal checks start at the clock tree, once the reset net
# has its buffers.
export PRE_FLOORPLAN_TCL = $(THC_ROOT)/syn/pnr_reset_pins.tcl
export PRE_CTS_TCL       = $(THC_ROOT)/syn/pnr_reset_pins_on.tcl

# -----------------------------------------------------------------------------
# Top with the units as blocks
# -----------------------------------------------------------------------------

# THC_BLOCKS is the folder of the unit abstracts: a LEF and a Liberty view at
# each corner for every unit, named as the top netlist's cells. The die is
# sized around the blocks, so the utilization target does not apply.
ifeq ($(DESIGN_NAME),thc_top)
ifneq ($(THC_BLOCKS),)
export ADDITIONAL_LEFS += $(sort $(wildcard $(THC_BLOCKS)/*.lef))
export WC_LIB_FILES    += $(sort $(wildcard $(THC_BLOCKS)/*_WC.lib))
export BC_LIB_FILES    += $(sort $(wildcard $(THC_BLOCKS)/*_BC.lib))

export PRE_FLOORPLAN_TCL   = $(THC_ROOT)/syn/pnr_top_floorplan.tcl
export MACRO_PLACEMENT_TCL = $(THC_ROOT)/syn/pnr_blocks.tcl
export PDN_TCL             = $(THC_ROOT)/syn/pnr_top_pdn.tcl
endif
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# routed nets and slack at each corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(THC_ROOT)/syn/pnr_signoff.tcl

# -----------------------------------------------------------------------------
# Units laid out alone
# -----------------------------------------------------------------------------

# A unit's die must hold its ports, at most one pin on every second track of
# M4 and M5 along the edges (about 10 pins a micron). Units with more ports
# than cells for that perimeter get a die sized from their port count, so
# their utilization ends well under the target.
ifeq ($(DESIGN_NAME),thc_pack)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 250 250
export CORE_AREA        = 2 2 248 248
endif
ifeq ($(DESIGN_NAME),thc_fab_port)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 330 330
export CORE_AREA        = 2 2 328 328
endif

# The RAM columns of thc_unpack (92 register files) need a taller and wider
# die than its cell area gives, or they meet in the middle of the core.
ifeq ($(DESIGN_NAME),thc_unpack)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 380 460
export CORE_AREA        = 2 2 378 458
endif

# Link and packing units: a hold repair without the buffer cap behind the
# clock tree, and the clock input at the middle of the bottom edge.
ifneq ($(filter $(DESIGN_NAME),thc_plane thc_plane_1 thc_pack thc_unpack thc_fab_port),)
export POST_CTS_TCL            = $(THC_ROOT)/syn/pnr_hold_repair.tcl
export IO_CONSTRAINTS          = $(THC_ROOT)/syn/pnr_clock_pin.tcl
endif

# Output hold slack of thc_fab_port fell by up to 25 ps between the repair on
# the global routes and the routed wires, so it is repaired to 40 ps.
ifeq ($(DESIGN_NAME),thc_fab_port)
export HOLD_SLACK_MARGIN = 40
endif
