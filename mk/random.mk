# =============================================================================
# random.mk : random job streams drawn by the testbench
# =============================================================================

STREAM_CASE       := dv/tests/streams/stream.json
STREAM_SEEDS      ?= 1 2 3
STREAM_SEEDS_LONG ?= $(shell seq 1 40)

.PHONY: test-streams test-streams-long

test-streams: $(addprefix stream-,$(STREAM_SEEDS))
test-streams-long: $(addprefix stream-,$(STREAM_SEEDS_LONG))
	$(call judge_results,$(addprefix stream-,$(STREAM_SEEDS_LONG)))

# The seed of the target is the testbench's seed, from which it draws the
# schedule; the burst library is the same for every seed.
stream-%: | $(RESULTS) $(FIGURES)
	@mkdir -p $(BUILD)/streams/$*
	@rm -f $(BUILD)/streams/$*/evm.log $(BUILD)/streams/$*/evm_float.json \
	  $(FIGURES)/evm-stream-$*.txt
	@status=PASS; \
	$(PYTHON) dv/model/gen_case.py $(STREAM_CASE) $(BUILD)/streams/$* \
	  > $(BUILD)/streams/$*/gen.log 2>&1 || status=FAIL; \
	if [ $$status = PASS ]; then \
	  $(call sim_run,dv/tb/tb.f,tb_top,$*,+outdir=$(BUILD)/streams/$* +seed=$*) \
	    > $(BUILD)/streams/$*/sim.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/tb/stream_truth.py $(BUILD)/streams/$* \
	    > $(BUILD)/streams/$*/truth.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/model/check.py $(BUILD)/streams/$* > $(BUILD)/streams/$*/check.log 2>&1 || \
	    status=FAIL; \
	  $(PYTHON) dv/model/evm_report.py stream stream-$* $(FIGURES)/evm-stream-$*.txt \
	    $(BUILD)/streams/$* > $(BUILD)/streams/$*/evm.log 2>&1 || status=FAIL; \
	fi; \
	echo $$status > $(RESULTS)/stream-$*; \
	echo "stream-$*: $$status"; \
	if [ -f $(BUILD)/streams/$*/evm.log ]; then head -1 $(BUILD)/streams/$*/evm.log; fi

# -----------------------------------------------------------------------------
# Stress streams: resets, disarms, overruns and faults on top of a stream
# -----------------------------------------------------------------------------
STRESS_CASE       := dv/tests/streams/stress.json
STRESS_SEEDS      ?= 1 2
STRESS_SEEDS_LONG ?= $(shell seq 1 26)

.PHONY: test-stress test-stress-long

test-stress: $(addprefix stress-,$(STRESS_SEEDS))
test-stress-long: $(addprefix stress-,$(STRESS_SEEDS_LONG))
	$(call judge_results,$(addprefix stress-,$(STRESS_SEEDS_LONG)))

stress-%: | $(RESULTS)
	@mkdir -p $(BUILD)/stress/$*
	@status=PASS; \
	$(PYTHON) dv/model/gen_case.py $(STRESS_CASE) $(BUILD)/stress/$* \
	  > $(BUILD)/stress/$*/gen.log 2>&1 || status=FAIL; \
	if [ $$status = PASS ]; then \
	  $(call sim_run,dv/tb/tb.f,tb_top,$*,+outdir=$(BUILD)/stress/$* +seed=$*) \
	    > $(BUILD)/stress/$*/sim.log 2>&1 || status=FAIL; \
	fi; \
	if [ -f $(BUILD)/stress/$*/rec_stress.txt ]; then \
	  $(PYTHON) dv/tb/stress_check.py $(BUILD)/stress/$* > $(BUILD)/stress/$*/check.log 2>&1 || \
	    status=FAIL; \
	else \
	  status=FAIL; \
	fi; \
	echo $$status > $(RESULTS)/stress-$*; \
	echo "stress-$*: $$status"
