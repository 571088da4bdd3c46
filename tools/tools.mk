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
# Latches, combinational loops, undriven and multiply driven nets are refused.
# $(call elab_check,TOP,FILELIST,TRUSTED_FILES)
elab_check = $(SYN_BIN) lint --top $(1) --rules chip --no-latches \
             --blackbox pcn_clock_gate $(foreach f,$(3),--ours $(f)) \
             --empty-blackboxes -f $(2)

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
SYN_SCRIPT := $(TOOLS_DIR)/synth.tcl
SYN_THREADS ?= $(shell nproc)
# $(call synth_run,OUTDIR FILELIST)
synth_run = $(SYN_BIN) $(SYN_SCRIPT) $(1) $(SYN_THREADS)
# $(call synth_unit,OUTDIR,FILELIST,TOP)
synth_unit = $(SYN_BIN) $(SYN_SCRIPT) $(1) $(2) $(SYN_THREADS) $(3)
PNR_EXE   := $(shell command -v $(PNR_BIN) 2>/dev/null)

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
