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
# of such a die holds. Each keeps a compact core and gets a wide margin, so
# that the die edge holds about 15 % more pin positions than the unit has
# pins. A core that fills such a die fails hold at the ports, because its
# long clock tree differs more between the corners than the one port clock
# of both corners can follow. The reader's core is less full, as its 8,070
# port nets all cross the core edge.
PIN_UTILIZATION_pcn_reader      = 30
PIN_MARGIN_pcn_condition        = 15
PIN_MARGIN_pcn_condition_search = 24
PIN_MARGIN_pcn_reader           = 67
PIN_MARGIN_pcn_sequencer        = 62

export CORE_UTILIZATION = $(or $(PIN_UTILIZATION_$(UNIT)),$(if $(filter $(UNIT),$(MACRO_UNITS)),30,40))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = $(or $(PIN_MARGIN_$(UNIT)),2)
export PLACE_DENSITY    = 0.60

# -----------------------------------------------------------------------------
# Port clock
# -----------------------------------------------------------------------------
# A unit listed here is timed in one mode per corner, so that its port clock
# takes the latency of its own tree at each corner. The reader's tree is
# about 110 ps longer at the slow corner than at the fast one. One port clock
# spanning both trees made its inputs miss hold at the slow corner and its
# outputs at the fast one, by more than hold repair could pad on 8,070 port
# paths. The sequencer's ports pass the live status straight through from
# its inputs, and one port clock over both trees asked more hold buffers of
# those paths than hold repair may insert in a unit of its size. Every other
# unit keeps the single port clock it was laid out with.
PORT_CLOCK_CORNERS_pcn_reader    = 1
PORT_CLOCK_CORNERS_pcn_sequencer = 1

export PORT_CLOCK_PER_CORNER = $(or $(PORT_CLOCK_CORNERS_$(UNIT)),0)

# -----------------------------------------------------------------------------
# Timing repair and reports
# -----------------------------------------------------------------------------
# The sequencer's hold repair before routing keeps a wider margin, because
# its port paths lost up to 17 ps of hold slack in detailed routing. The
# spectrum buffer's write data into one macro ended 0.5 ps short of hold at
# the fast corner after routing with the default margin of 10 ps.
HOLD_MARGIN_pcn_sequencer = 30
HOLD_MARGIN_pcn_specbuf   = 20

export HOLD_SLACK_MARGIN  = $(or $(HOLD_MARGIN_$(UNIT)),10)
export SETUP_SLACK_MARGIN = 0
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corner_report.tcl
