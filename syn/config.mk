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

# Placement by wire length alone, and no repair after global routing, so that
# the reduced build gets through in one pass. Setup and hold are repaired
# after the clock tree.
export GPL_TIMING_DRIVEN       = 0
export GPL_ROUTABILITY_DRIVEN  = 0
export SKIP_INCREMENTAL_REPAIR = 1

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

# The clock tree balances the unit clock pins against the registers with the
# delay cells HB1xp67 to HB4xp67, so these are taken off the platform's list
# of cells not to use. Without them the tree builder fails (CTS-0900). The
# platform sets its list after this file, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* SDF* ICG* \
                                 A*xp*_ASAP7* F*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* \
                                 M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7*
endif
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# routed nets and slack at each corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(THC_ROOT)/syn/pnr_signoff.tcl

