# =============================================================================
# config.mk : layout of one Pecan-RX unit at the ASAP7 corners
# =============================================================================

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(strip $(UNIT)),)
  $(error UNIT names the unit to lay out)
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

# The netlist comes from synthesis (SYNTH_NETLIST_FILES on the command line)
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(PROJECT_ROOT)/syn/pcn_rx_top.sdc

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
MACROS                  = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 4 4

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# Units built mostly of macros get a lower utilization, so that the macros
# leave channels for the logic around them.
MACRO_UNITS             = pcn_capture pcn_specbuf pcn_chest pcn_llr_out pcn_ifo

# Units whose ports carry the burst's gain log have more pins than the edge
# of a 40 % die holds. Their utilization is set so that the die perimeter
# holds about 15 % more pin positions than they need.
PIN_UTILIZATION_pcn_condition = 24
PIN_UTILIZATION_pcn_reader    = 5
PIN_UTILIZATION_pcn_sequencer = 12

export CORE_UTILIZATION = $(or $(PIN_UTILIZATION_$(UNIT)),$(if $(filter $(UNIT),$(MACRO_UNITS)),30,40))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60

# -----------------------------------------------------------------------------
# Timing repair and reports
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corner_report.tcl
