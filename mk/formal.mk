# =============================================================================
# formal.mk : proofs and simulation of the bound checkers
# =============================================================================

FORMAL_DIR     := $(BUILD)/formal
FORMAL_JOBS    ?= $(shell nproc 2>/dev/null || echo 2)
FORMAL_TIMEOUT ?= 900
FORMAL_TASKS   := job_queue.small job_queue.full job_queue.cover \
                  llr_out.prove llr_out.order llr_out.cover \
                  specbuf.prove specbuf.cover \
                  capture.prove capture.cover \
                  reader.prove reader.cover \
                  sequencer.prove sequencer.bound sequencer.cover \
                  demap.prove demap.cover

# Units whose checkers run in the simulator, and the test that carries each
SVA_UNITS      := llr_out:demap demap:demap specbuf:specbuf capture:capture reader:reader
SVA_CASES      := smoke stall_data_lost queue_full bad_job
SVA_TOP        := job_queue llr_out specbuf capture reader sequencer demap

.PHONY: formal formal-sva

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)/status
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(addprefix $(FORMAL_DIR)/status/,$(FORMAL_TASKS)) || true
	@printf "%-18s %-8s %-6s %-8s %s\n" Task Mode Depth Seconds Result
	@failed=0; for task in $(FORMAL_TASKS); do \
	  if [ -f $(FORMAL_DIR)/status/$$task ]; then cat $(FORMAL_DIR)/status/$$task; \
	  else printf "%-18s %-8s %-6s %-8s %s\n" $$task - - - MISSING; fi; \
	  grep -q " PASS$$" $(FORMAL_DIR)/status/$$task 2>/dev/null || failed=1; \
	done; \
	if [ $$failed = 0 ]; then echo "formal: PASS"; else echo "formal: FAIL"; exit 1; fi

# An undecided proof, a time-out or a crash leaves no PASS in the log. Every
# task gets its own folder because the tasks of one file share a status
# database.
$(FORMAL_DIR)/status/%:
	@file=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	start=$$(date +%s); \
	( cd formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(FORMAL_DIR))/$*/$$file \
	    $$file.sby $$task ) > $(FORMAL_DIR)/$*.log 2>&1; \
	if grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log; then result=PASS; else result=FAIL; fi; \
	mode=$$(sed -n "s/^$$task: mode //p" formal/$$file.sby); \
	depth=$$(sed -n "s/^$$task: depth //p" formal/$$file.sby); \
	case $$mode in prove) [ -n "$$depth" ] && depth="k=$$depth" || depth=pdr;; esac; \
	printf "%-18s %-8s %-6s %-8s %s\n" $* $$mode $${depth:--} $$(( $$(date +%s) - start )) $$result > $@; \
	cat $@

# -----------------------------------------------------------------------------
# Checkers in the simulator
# -----------------------------------------------------------------------------
formal-sva: | $(RESULTS)
	@mkdir -p $(FORMAL_DIR)/sva
	@failed=0; \
	for pair in $(SVA_UNITS); do \
	  unit=$${pair%%:*}; test=$${pair##*:}; run=$(FORMAL_DIR)/sva/unit-$$test; mkdir -p $$run; \
	  { echo "-f dv/unit/$$test/files.f"; echo formal/pcn_$${unit}_check.sv; \
	    echo formal/pcn_$${unit}_bind.sv; } > $$run/files.f; \
	  status=PASS; \
	  if [ -f dv/unit/$$test/gen.py ]; then \
	    $(PYTHON) dv/unit/$$test/gen.py $$run > $$run/gen.log 2>&1 || status=FAIL; \
	  fi; \
	  if [ $$status = PASS ]; then \
	    $(call sim_run,$$run/files.f,tb_$$test,$(SEED),+outdir=$$run) > $$run/sim.log 2>&1 || status=FAIL; \
	    grep -q -E "^[0-9]+ passed, 0 failed" $$run/sim.log || status=FAIL; \
	  fi; \
	  echo "sva unit-$$test ($$unit): $$status"; [ $$status = PASS ] || failed=1; \
	done; \
	for case in $(SVA_CASES); do \
	  run=$(FORMAL_DIR)/sva/case-$$case; mkdir -p $$run; \
	  { echo "-f dv/tb/tb.f"; for unit in $(SVA_TOP); do \
	      echo formal/pcn_$${unit}_check.sv; echo formal/pcn_$${unit}_bind.sv; done; } > $$run/files.f; \
	  status=PASS; \
	  $(PYTHON) dv/model/gen_case.py dv/tests/cases/$$case.json $$run > $$run/gen.log 2>&1 || status=FAIL; \
	  if [ $$status = PASS ]; then \
	    $(call sim_run,$$run/files.f,tb_top,$(SEED),+outdir=$$run +seed=$(SEED)) > $$run/sim.log 2>&1 || status=FAIL; \
	  fi; \
	  if [ $$status = PASS ]; then \
	    $(PYTHON) dv/model/check.py $$run > $$run/check.log 2>&1 || status=FAIL; \
	  fi; \
	  echo "sva case-$$case: $$status"; [ $$status = PASS ] || failed=1; \
	done; \
	exit $$failed
