# =============================================================================
# levels.mk : gain steps per burst over level and MAX_STEP
# =============================================================================

SWEEP       := $(BUILD)/level_sweep
SWEEP_STEPS ?=
LEVEL_CASES := $(filter level_%,$(CASES)) clip_step_late

.PHONY: level-sweep level-report

# Every sweep point runs as a top-level case from its own case folder and
# build folder. Points that fail their checks are results, so the target
# fails only when a point leaves no result. SWEEP_STEPS="4" runs one MAX_STEP.
level-sweep:
	@mkdir -p $(SWEEP)
	$(PYTHON) scripts/level_sweep.py write $(SWEEP)/json --steps "$(SWEEP_STEPS)" \
	  > $(SWEEP)/names.txt
	-$(MAKE) --no-print-directory -k BUILD=$(SWEEP) CASE_DIR=$(SWEEP)/json \
	  $$(sed 's/[^ ]\+/case-&/g' $(SWEEP)/names.txt)
	$(PYTHON) scripts/level_sweep.py report $(SWEEP)/cases --steps "$(SWEEP_STEPS)" \
	  --output $(SWEEP)/level_sweep.txt

# Gain steps, float listen peak and EVM of the level cases
level-report: $(addprefix case-,$(LEVEL_CASES))
	$(PYTHON) scripts/level_sweep.py cases $(addprefix $(BUILD)/cases/,$(LEVEL_CASES)) \
	  > $(BUILD)/level_report.txt || { cat $(BUILD)/level_report.txt; exit 1; }
	@cat $(BUILD)/level_report.txt
