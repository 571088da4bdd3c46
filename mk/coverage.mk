# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COV_DIR      := $(BUILD)/coverage
COV_JOBS     ?= $(shell nproc 2>/dev/null || echo 2)
COV_THREADS  ?= 2
COV_MIN      ?= 90
COV_TIMEOUT  ?= 1200
# One integer-offset statistics shard also runs. Its 50 bursts carry the
# burst serial past 15 and give the charge a decision against the ratio
# metric, which none of the shorter cases reaches.
COV_SHARDS   := acq_ifo_mp30_s00
COV_RUNS     := $(addsuffix .unit,$(UNITS)) $(addsuffix .case,$(PLAIN_CASES) $(COV_SHARDS))

COV_VERILATE := verilator --binary --timing --assert -Wno-fatal \
                --coverage-line --coverage-user -j $(COV_THREADS)

# Runs go on after a failed assertion so that their data is kept. Every error
# message still fails the run.
COV_PLUSARGS := +verilator+error+limit+100000

# Checkers of the formal properties, bound into the builds holding their unit
COV_SVA_top     := job_queue llr_out specbuf capture reader sequencer demap
COV_SVA_capture := capture
COV_SVA_demap   := llr_out demap
COV_SVA_reader  := reader
COV_SVA_specbuf := specbuf
cov_sva = $(foreach unit,$(COV_SVA_$(1)),formal/pcn_$(unit)_check.sv formal/pcn_$(unit)_bind.sv)

.PHONY: coverage
.PRECIOUS: $(COV_DIR)/obj/%/stamp

# -----------------------------------------------------------------------------
# Regression and report
# -----------------------------------------------------------------------------
coverage:
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)/status $(COV_DIR)/data
	@echo "coverage: $(words $(COV_RUNS)) runs, $(COV_JOBS) at a time"
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(COV_JOBS) \
	  $(addprefix $(COV_DIR)/status/,$(COV_RUNS)) || true
	@$(PYTHON) scripts/coverage_report.py --min $(COV_MIN) --known doc/known_issues.rst \
	  --runs $(COV_DIR)/run --sim-error '%(Error|Fatal)' \
	  --exclusions dv/coverage_exclusions.txt --status $(COV_DIR)/status \
	  --merged $(COV_DIR)/merged.dat --expect $(words $(COV_RUNS)) \
	  $$(ls $(COV_DIR)/data/*.dat 2>/dev/null) > $(COV_DIR)/report.txt; \
	  status=$$?; cat $(COV_DIR)/report.txt; exit $$status

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# A build always leaves its stamp, so that a failed build fails its runs.
$(COV_DIR)/obj/top/stamp:
	@mkdir -p $(@D)
	@if $(COV_VERILATE) -f dv/tb/tb.f $(call cov_sva,top) --top-module tb_top \
	      -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; tail -20 $(@D)/build.log; fi

$(COV_DIR)/obj/%/stamp:
	@mkdir -p $(@D)
	@if $(COV_VERILATE) -f dv/unit/$*/files.f $(call cov_sva,$*) --top-module tb_$* \
	      -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; tail -20 $(@D)/build.log; fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
$(COV_DIR)/status/%.unit: $(COV_DIR)/obj/%/stamp
	@run=$(COV_DIR)/run/$*.unit; mkdir -p $$run; start=$$(date +%s); status=PASS; \
	grep -q PASS $< || status=FAIL; \
	if [ $$status = PASS ] && [ -f dv/unit/$*/gen.py ]; then \
	  $(PYTHON) dv/unit/$*/gen.py $$run > $$run/gen.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  timeout $(COV_TIMEOUT) $(COV_DIR)/obj/$*/Vtb +outdir=$$run +seed=$(SEED) $(COV_PLUSARGS) \
	    +verilator+coverage+file+$(COV_DIR)/data/$*.unit.dat > $$run/sim.log 2>&1 || status=FAIL; \
	  grep -q -E "^[0-9]+ passed, 0 failed" $$run/sim.log || status=FAIL; \
	  ! grep -q "%Error" $$run/sim.log || status=FAIL; \
	fi; \
	echo "$$status $$(( $$(date +%s) - start ))" > $@; \
	echo "coverage $*.unit: $$status"

$(COV_DIR)/status/%.case: $(COV_DIR)/obj/top/stamp
	@run=$(COV_DIR)/run/$*.case; mkdir -p $$run; start=$$(date +%s); status=PASS; \
	grep -q PASS $< || status=FAIL; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json $$run > $$run/gen.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  timeout $(COV_TIMEOUT) $(COV_DIR)/obj/top/Vtb +outdir=$$run +seed=$(SEED) $(COV_PLUSARGS) \
	    +verilator+coverage+file+$(COV_DIR)/data/$*.case.dat > $$run/sim.log 2>&1 || status=FAIL; \
	  ! grep -q "%Error" $$run/sim.log || status=FAIL; \
	  $(PYTHON) dv/model/check.py $$run > $$run/check.log 2>&1 || status=FAIL; \
	fi; \
	echo "$$status $$(( $$(date +%s) - start ))" > $@; \
	echo "coverage $*.case: $$status"
