# =============================================================================
# Makefile : lint, tests and elaboration checks of Pecan-RX
# =============================================================================

TOOLS_DIR := tools
include $(TOOLS_DIR)/tools.mk

BUILD    ?= build
TOP      := pcn_rx_top
RTL_F    := rtl/pcn_rx_syn.f
SIM_F    := rtl/pcn_rx_top.f
SEED     ?= 1
PYTHON   ?= python3
CASE_DIR ?= dv/tests/cases
RESULTS  := $(BUILD)/results

UNITS    := $(sort $(notdir $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))))
CASES    := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))

# Cases that also run with every register of the block starting at random
RANDOM_CASES := smoke reset_mid_job

# Shards of the acquisition statistics run last, in parallel. The shards with
# the integer-offset charge off run only in the longer target test-stats-long,
# and the long shards next to the DC bin only in test-stats-ifodc-long.
LONG_STAT_CASES := $(filter acq_w0_%,$(CASES))
IFODC_LONG_CASES := $(filter acq_ifodc_long_%,$(CASES))
STAT_CASES      := $(filter-out $(LONG_STAT_CASES) $(IFODC_LONG_CASES),$(filter acq_%,$(CASES)))
PLAIN_CASES     := $(filter-out acq_%,$(CASES))

# EVM statistics against the genie chain. Four shards of each group run in make
# test, every shard in test-evm-stats-long.
EVM_STAT_SHARDS     := 00 01 02 03
EVM_STAT_GROUPS     := evm_stats_s evm_stats24_s evm_qpsk10_s evm_qam16_s
EVM_STAT_CASES      := $(foreach group,$(EVM_STAT_GROUPS),$(addprefix $(group),$(EVM_STAT_SHARDS)))
EVM_STAT_CASES_LONG := $(filter $(addsuffix %,$(EVM_STAT_GROUPS)),$(CASES))
PLAIN_CASES         := $(filter-out $(EVM_STAT_CASES_LONG),$(PLAIN_CASES))
FIGURES             := $(BUILD)/figures

.PHONY: all lint lint-verilator lint-slang test test-units test-model test-cases \
        test-stats test-stats-long stats-ifo-charge test-random elab synth power mutants \
        clean help

all: lint test elab

help:
	@echo "lint   Verilator -Wall and slang on the shipped build"
	@echo "test   unit tests, model self-test, top-level cases, statistics"
	@echo "elab   synthesis read of the whole design"
	@echo "synth  full-size synthesis and timing"
	@echo "power  listen against receive dynamic power (after synth)"
	@echo "pnr    layout of every unit, judged; pnr UNIT=NAME one unit"
	@echo "mutants  deliberate test bugs against their tests"
	@echo "coverage  line and branch coverage of the RTL"
	@echo "level-sweep  gain steps in the burst over level and MAX_STEP"
	@echo "level-report  gain steps, listen peak and EVM of the level cases"
	@echo "clip-scan  float-model offsets of strong and clipped bursts, by saturation rule"
	@echo "formal  proofs of the queue, stream and slot properties"
	@echo "unit-NAME, case-NAME  one test"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(SIM_F)

lint-slang:
	slang --top $(TOP) -f $(SIM_F) --error-limit 0 > $(BUILD)/slang.log 2>&1 || \
	  { cat $(BUILD)/slang.log; exit 1; }
	@if grep -q "warning:" $(BUILD)/slang.log; then cat $(BUILD)/slang.log; exit 1; fi
	@tail -1 $(BUILD)/slang.log

$(BUILD) $(RESULTS):
	mkdir -p $@

$(FIGURES):
	mkdir -p $@

lint-slang: | $(BUILD)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The clock gate and the SRAM models are trusted files, read apart from the
# list, and the macros stay black boxes.
ELAB_MACROS := $(sort $(basename $(notdir $(wildcard rtl/macros/*.sv))))

elab: | $(BUILD)
	grep -v pcn_clock_gate.sv $(RTL_F) > $(BUILD)/elab.f
	$(call elab_check,$(TOP),$(BUILD)/elab.f,rtl/common/pcn_clock_gate.sv \
	  $(wildcard rtl/macros/*.sv),$(ELAB_MACROS),$(BUILD)) \
	  > $(BUILD)/elab.log 2>&1 || { cat $(BUILD)/elab.log; exit 1; }
	$(call elab_judge,$(BUILD))

# -----------------------------------------------------------------------------
# Synthesis of the full-size design (outside continuous integration)
# -----------------------------------------------------------------------------
synth: | $(BUILD)
	$(call synth_run,$(BUILD)/synth $(RTL_F)) > $(BUILD)/synth.log 2>&1 || \
	  { tail -40 $(BUILD)/synth.log; exit 1; }
	@cat $(BUILD)/synth/synth_report.txt

# -----------------------------------------------------------------------------
# Power and gate-level runs (after synth)
# -----------------------------------------------------------------------------
# Listen against receive power and the netlist runs are in mk/power.mk.

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Unit synthesis, layout and equivalence are in mk/impl.mk.

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs, each applied to a copy of the tree
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/run_mutants.py

# A longer target fails unless its judgement and every run behind it left PASS
# $(call judge_results,RESULT_NAMES)
judge_results = @failed=0; for name in $(1); do \
	  result=$$(cat $(RESULTS)/$$name 2> /dev/null || echo MISSING); \
	  [ "$$result" = PASS ] || { echo "$$name: $$result"; failed=1; }; \
	done; exit $$failed

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every test leaves PASS or FAIL in $(RESULTS)/<name>; the summary compares the
# failures with the tests listed in the known-issues document.
test: | $(RESULTS)
	rm -f $(RESULTS)/*
	rm -f $(FIGURES)/*
	$(MAKE) --no-print-directory -k test-units test-model test-cases test-random test-streams \
	  test-stress test-stats test-evm-stats || true
	$(PYTHON) scripts/summarize.py $(RESULTS) doc/known_issues.rst \
	  --sim-error '$(SIM_ERROR_LINES)'

test-units: $(addprefix unit-,$(UNITS))
test-random: $(addprefix random-,$(RANDOM_CASES))
test-cases: $(addprefix case-,$(PLAIN_CASES))
test-stats: $(addprefix case-,$(STAT_CASES))
	@if [ -n "$(STAT_CASES)" ]; then \
	  if $(PYTHON) dv/model/acq_stats.py $(addprefix $(BUILD)/cases/,$(STAT_CASES)) \
	       > $(BUILD)/acq_stats.log 2>&1; \
	  then echo PASS > $(RESULTS)/acq_stats; else echo FAIL > $(RESULTS)/acq_stats; fi; \
	  cat $(BUILD)/acq_stats.log; \
	fi

test-stats-long: $(addprefix case-,$(LONG_STAT_CASES))
	@if $(PYTHON) dv/model/acq_stats.py $(addprefix $(BUILD)/cases/,$(LONG_STAT_CASES)) \
	     > $(BUILD)/acq_stats_long.log 2>&1; \
	then echo PASS > $(RESULTS)/acq_stats_long; else echo FAIL > $(RESULTS)/acq_stats_long; fi; \
	cat $(BUILD)/acq_stats_long.log
	$(call judge_results,acq_stats_long $(addprefix case-,$(LONG_STAT_CASES)))

# Genie, float and design EVM of every statistics burst on its own samples
.PHONY: test-evm-stats test-evm-stats-long

test-evm-stats: $(addprefix case-,$(EVM_STAT_CASES)) | $(FIGURES)
	@if $(PYTHON) dv/model/evm_report.py stats evm_stats $(FIGURES)/evm_stats.txt \
	     --min-bursts 20 $(addprefix $(BUILD)/cases/,$(EVM_STAT_CASES)) \
	     > $(BUILD)/evm_stats.log 2>&1; \
	then echo PASS > $(RESULTS)/evm_stats; else echo FAIL > $(RESULTS)/evm_stats; fi; \
	cat $(BUILD)/evm_stats.log

test-evm-stats-long: $(addprefix case-,$(EVM_STAT_CASES_LONG)) | $(FIGURES)
	@if $(PYTHON) dv/model/evm_report.py stats evm_stats_long $(FIGURES)/evm_stats_long.txt \
	     --min-bursts 100 --min-other 40 $(addprefix $(BUILD)/cases/,$(EVM_STAT_CASES_LONG)) \
	     > $(BUILD)/evm_stats_long.log 2>&1; \
	then echo PASS > $(RESULTS)/evm_stats_long; else echo FAIL > $(RESULTS)/evm_stats_long; fi; \
	cat $(BUILD)/evm_stats_long.log
	$(call judge_results,evm_stats_long $(addprefix case-,$(EVM_STAT_CASES_LONG)))

# Tracking settings against the genie chain on the recorded samples of shards
# already simulated, outside CI. TUNE_ARGS takes --only settings.
TUNE_CASES ?= $(EVM_STAT_CASES_LONG)
TUNE_ARGS  ?=

.PHONY: tune-tracking
tune-tracking:
	$(PYTHON) dv/model/tune_tracking.py $(TUNE_ARGS) $(addprefix $(BUILD)/cases/,$(TUNE_CASES)) \
	  | tee $(BUILD)/tune_tracking.log

.PHONY: test-stats-ifodc-long
test-stats-ifodc-long: $(addprefix case-,$(IFODC_LONG_CASES))
	@if $(PYTHON) dv/model/acq_stats.py $(addprefix $(BUILD)/cases/,$(IFODC_LONG_CASES)) \
	     > $(BUILD)/acq_stats_ifodc_long.log 2>&1; \
	then echo PASS > $(RESULTS)/acq_stats_ifodc_long; \
	else echo FAIL > $(RESULTS)/acq_stats_ifodc_long; fi; \
	cat $(BUILD)/acq_stats_ifodc_long.log
	$(call judge_results,acq_stats_ifodc_long $(addprefix case-,$(IFODC_LONG_CASES)))

# Float-model error rates of the integer-offset search for each charge weight
stats-ifo-charge: | $(RESULTS)
	$(PYTHON) dv/model/ifo_charge.py --ifo-range 16 | tee $(BUILD)/ifo_charge_16.log
	$(PYTHON) dv/model/ifo_charge.py --ifo-range 512 | tee $(BUILD)/ifo_charge_512.log

# Float-model offsets of the attack-step, strong-burst and drawn sets under the
# saturation rule, the limit of 96 and the three tests alone, on 12-bit and
# unlimited samples and with the integer-offset charge off. CLIP_SCAN_ARGS
# takes --bursts, --strong-bursts, --draws and --jobs.
CLIP_SCAN_ARGS ?=

.PHONY: clip-scan
clip-scan: | $(BUILD)
	$(PYTHON) dv/model/clip_scan.py --output $(BUILD)/clip_scan $(CLIP_SCAN_ARGS) \
	  > $(BUILD)/clip_scan.log 2>&1 || { cat $(BUILD)/clip_scan.log; exit 1; }
	@cat $(BUILD)/clip_scan.log

test-model: | $(RESULTS)
	@if [ -f dv/model/test_model.py ]; then \
	  if $(PYTHON) dv/model/test_model.py > $(BUILD)/test_model.log 2>&1; \
	  then echo PASS > $(RESULTS)/model; else echo FAIL > $(RESULTS)/model; fi; \
	  tail -1 $(BUILD)/test_model.log; \
	fi

unit-%: | $(RESULTS)
	@mkdir -p $(BUILD)/unit/$*
	@status=PASS; \
	if [ -f dv/unit/$*/gen.py ]; then \
	  $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$* > $(BUILD)/unit/$*/gen.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(call sim_run,dv/unit/$*/files.f,tb_$*,$(SEED),+outdir=$(BUILD)/unit/$*) \
	    > $(BUILD)/unit/$*/sim.log 2>&1 || status=FAIL; \
	  grep -q -E "^[0-9]+ passed, 0 failed" $(BUILD)/unit/$*/sim.log || status=FAIL; \
	fi; \
	echo $$status > $(RESULTS)/unit-$*; \
	echo "unit-$*: $$status ($$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/unit/$*/sim.log | tail -1))"

case-%: | $(RESULTS)
	@mkdir -p $(BUILD)/cases/$*
	@status=PASS; \
	$(PYTHON) dv/model/gen_case.py $(CASE_DIR)/$*.json $(BUILD)/cases/$* \
	  > $(BUILD)/cases/$*/gen.log 2>&1 || status=FAIL; \
	if [ $$status = PASS ]; then \
	  $(call sim_run,dv/tb/tb.f,tb_top,$(SEED),+outdir=$(BUILD)/cases/$* +seed=$(SEED)) \
	    > $(BUILD)/cases/$*/sim.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/model/check.py $(BUILD)/cases/$* > $(BUILD)/cases/$*/check.log 2>&1 || status=FAIL; \
	fi; \
	echo $$status > $(RESULTS)/case-$*; \
	echo "case-$*: $$status"

random-%: | $(RESULTS)
	@mkdir -p $(BUILD)/random/$*
	@status=PASS; \
	$(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json $(BUILD)/random/$* \
	  > $(BUILD)/random/$*/gen.log 2>&1 || status=FAIL; \
	if [ $$status = PASS ]; then \
	  $(call sim_run_random,dv/tb/tb.f,tb_top,$(SEED),+outdir=$(BUILD)/random/$* +seed=$(SEED),tb_top.u_dut) \
	    > $(BUILD)/random/$*/sim.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/model/check.py $(BUILD)/random/$* > $(BUILD)/random/$*/check.log 2>&1 || status=FAIL; \
	fi; \
	echo $$status > $(RESULTS)/random-$*; \
	echo "random-$*: $$status"

clean:
	rm -rf $(BUILD)

include mk/random.mk
include mk/coverage.mk
include mk/formal.mk
include mk/impl.mk
include mk/power.mk
include mk/levels.mk
