# =============================================================================
# config.mk : layout settings of one block on ASAP7
# =============================================================================

# The block comes from the make target: PNR_TOP (module), PNR_BLOCK (name)
# and PNR_NETLIST (synthesized netlist of the reduced sizes)

HRM_ROOT                  ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(HRM_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------

RAM_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
             fakeram7_128x64 fakeram7_64x256 fakeram7_64x28

export ADDITIONAL_LEFS     = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# A halo of 2 um left the router with spacing faults at the pins of the
# register-file macros, so they get 4 um
export MACRO_PLACE_HALO    = 4 4
export GDS_ALLOW_EMPTY     = fake.*
# A block with a file in pnr/macros places its macros there
export MACRO_PLACEMENT_TCL = $(wildcard $(HRM_ROOT)/pnr/macros/$(PNR_BLOCK).tcl)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# The units have thousands of ports, so pins take every track and the core
# is kept sparse to give the die a longer edge
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION   ?= 30
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY      ?= 0.60

# Hold is repaired with a little margin at the fast corner
export HOLD_SLACK_MARGIN   = 10
export SETUP_SLACK_MARGIN  = 0
