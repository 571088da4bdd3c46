# =============================================================================
# config.mk : layout of pcn_job_queue at the ASAP7 corners
# =============================================================================

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM         = asap7
export DESIGN_NAME      = pcn_job_queue
export DESIGN_NICKNAME  = pcn_job_queue

# The netlist comes from synthesis (SYNTH_NETLIST_FILES on the command line)
export VERILOG_FILES    = $(PROJECT_ROOT)/rtl/common/pcn_pkg.sv \
                          $(PROJECT_ROOT)/rtl/ctrl/pcn_job_queue.sv
export SDC_FILE         = $(PROJECT_ROOT)/syn/pcn_rx_top.sdc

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
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60
