# =============================================================================
# tools.mk : commands of the simulator, synthesis, router and equivalence tools
# =============================================================================

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn
PNR_BIN ?= laypnr
EQC_BIN ?= eqcheck

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# $(call sim_run,FILELIST,TOP,SEED,PLUSARGS)
sim_run = $(SIM_BIN) sim -f $(1) --top $(2) --seed $(3) $(4)

# Error and fatal lines of a simulation log, for the judgement of listed tests
SIM_ERROR_LINES := ^(ERROR|FATAL):

# Same run with a second top that dumps a VCD of a window of cycles, and
# unpacked arrays in the dump
# $(call sim_dump,FILELIST,TOP,SEED,PLUSARGS,DUMP_FILE,DUMP_TOP)
sim_dump = $(SIM_BIN) sim -f $(1) $(5) --top $(2) --top $(6) --seed $(3) \
           --timescale 1ps/1ps +vcd_arrays $(4)

# Same run with every register of the DUT starting from a random value
# $(call sim_run_random,FILELIST,TOP,SEED,PLUSARGS,INSTANCE)
sim_run_random = $(SIM_BIN) sim -f $(1) --top $(2) --seed $(3) \
                 --two-state=random:$(3) --two-state-scope $(5) $(4)

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
# Loops, undriven and multiply driven nets are refused. The clock gate is read
# from its own model, so that its latch is seen, and the SRAM macros stay
# black boxes as in synthesis. The clock name matches no port, so that the
# latch list holds every latch, and elab_check.py accepts only those of the
# clock gates. It also classifies every line of the log against
# elab_waivers.txt.
# $(call elab_check,TOP,FILELIST,TRUSTED_FILES,BLACK_BOXES,OUTDIR)
elab_check = $(SYN_BIN) --run-record $(5)/elab.run.json lint --top $(1) --rules chip \
             --clock no_clock $(foreach f,$(3),--ours $(f)) $(foreach m,$(4),--blackbox $(m)) \
             --lists $(5)/elab_ -f $(2)
# $(call elab_judge,OUTDIR)
elab_judge = $(PYTHON) $(TOOLS_DIR)/elab_check.py --log $(1)/elab.log \
             --record $(1)/elab.run.json --latches $(1)/elab_latch.txt \
             --waivers $(TOOLS_DIR)/elab_waivers.txt

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
SYN_SCRIPT := $(TOOLS_DIR)/synth.tcl
SYN_THREADS ?= $(shell nproc)
# $(call synth_run,OUTDIR FILELIST)
synth_run = $(SYN_BIN) $(SYN_SCRIPT) $(1) $(SYN_THREADS)
# $(call synth_unit,OUTDIR,FILELIST,TOP[,MODULE,PARAMETERS])
synth_unit = $(SYN_BIN) $(SYN_SCRIPT) $(1) $(2) $(SYN_THREADS) $(3) $(or $(4),$(3)) $(5)
PNR_EXE   := $(shell command -v $(PNR_BIN) 2>/dev/null)
PNR_CORES ?= 4
# The OpenROAD flow scripts, with the router in place of openroad. The flow
# runs serially and stops at its first error, whatever -j and -k the caller
# was given, because its steps leave files that later steps need. Before each
# step pnr_align.tcl has the virtual clock of the port delays follow the
# unit's own clock tree.
PNR_HOOK   := $(CURDIR)/$(TOOLS_DIR)/pnr_align.tcl
PNR_STEPS  := FLOORPLAN GLOBAL_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
# $(call pnr_flow,UNIT,CONFIG,WORK_HOME,NETLIST)
pnr_flow = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) \
           WORK_HOME=$(3) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) UNIT=$(1) \
           SYNTH_NETLIST_FILES=$(4) $(foreach step,$(PNR_STEPS),PRE_$(step)_TCL=$(PNR_HOOK))

# The top level's own logic, with the units kept as modules of the ports of
# their text, for the timing of the whole block
# $(call synth_glue,OUTDIR,FILELIST,UNIT_MODULES)
synth_glue = $(SYN_BIN) $(TOOLS_DIR)/glue.tcl $(1) $(2) $(SYN_THREADS) $(3)

# A timing script under the settings of the layout flow (libraries of each
# corner, constraints), run by the router's timer. The flow's run target
# passes on no exit status, so the script's summary is judged instead.
# $(call block_timing,SCRIPT,WORK_HOME)
block_timing = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(2) OPENROAD_EXE=$(PNR_EXE) \
               NUM_CORES=$(PNR_CORES) UNIT=pcn_rx_top RUN_SCRIPT=$(1) run

# Equivalence of a unit's netlist with its RTL, macros at their pins. A unit
# built from a module with other parameters names the module and its values.
# $(call eq_unit,UNIT,NETLIST,STAGES,OUTDIR[,MODULE,PARAMETERS])
EQ_BUDGET ?= 1800
eq_module = --module $(or $(1),$(2)) $(foreach parameter,$(3),--parameter $(parameter))
eq_unit = $(PYTHON) $(TOOLS_DIR)/eq_unit.py --top $(1) $(call eq_module,$(5),$(1),$(6)) \
          --netlist $(2) --stages $(3) \
          --file-list $(RTL_F) $(foreach m,$(wildcard rtl/macros/*.sv),--macro $(m)) \
          --out $(4) --budget $(EQ_BUDGET) --threads $(PNR_CORES)

# The same in two jobs: the RTL against the synthesized netlist, then that
# netlist against the routed one, register by register. An x that the
# reference findings name is taken as don't care, and the result says so.
# $(call eq_split,UNIT,ROUTED,SYNTHESIZED,STAGES,OUTDIR[,MODULE,PARAMETERS])
eq_split = $(PYTHON) $(TOOLS_DIR)/eq_unit.py --top $(1) $(call eq_module,$(6),$(1),$(7)) \
           --netlist $(2) --synthesized $(3) \
           --stages $(4) --golden-x findings \
           --file-list $(RTL_F) $(foreach m,$(wildcard rtl/macros/*.sv),--macro $(m)) \
           --out $(5) --budget $(EQ_BUDGET) --threads $(PNR_CORES)

TOOL_VERSIONS = $(SIM_BIN) --version; $(SYN_BIN) --version | head -1; \
                $(PNR_BIN) -version | head -1; $(EQC_BIN) --version | head -1

# -----------------------------------------------------------------------------
# Presence check, run first by continuous integration
# -----------------------------------------------------------------------------
.PHONY: tools-check
tools-check:
	@for tool in $(SIM_BIN) $(SYN_BIN) $(PNR_BIN) $(EQC_BIN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(TOOL_VERSIONS)
include $(TOOLS_DIR)/gatelevel.mk
