# =============================================================================
# power.mk : listen and receive power, runs of the synthesized netlist
# =============================================================================

POWER       := $(BUILD)/power
GATE        := $(BUILD)/gate
NETLIST     ?= $(BUILD)/synth/$(TOP).v
CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
SRAM_MODELS := $(sort $(wildcard rtl/macros/*.sv))

.PHONY: gate gate-files power-units

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
# Synthesis runs first when the netlist is missing. An existing netlist is
# kept, so a netlist from an earlier run must be removed to follow the RTL.
$(BUILD)/synth/$(TOP).v:
	$(MAKE) --no-print-directory synth

# -----------------------------------------------------------------------------
# Netlist testbench
# -----------------------------------------------------------------------------
# The testbench top without the monitors that probe inside the block, then
# the SRAM models, the netlist and the cell models. The cell models come last
# because they set their own time unit.
$(GATE)/files.f: $(NETLIST) dv/tb/tb_top.sv dv/tb/tb.f scripts/gate_tb.py
	@mkdir -p $(GATE)
	$(PYTHON) scripts/gate_tb.py dv/tb/tb_top.sv dv/tb/tb.f $(GATE)
	{ echo rtl/common/pcn_pkg.sv; cat $(GATE)/tb_files.f; \
	  for file in $(SRAM_MODELS) $(NETLIST) $(CELL_MODELS); do echo $$file; done; } > $@

gate-files: $(GATE)/files.f

# -----------------------------------------------------------------------------
# Gate-level runs (outside continuous integration, after synth)
# -----------------------------------------------------------------------------
# A case runs on the RTL and on the netlist from unknown state. The RTL run
# must pass its checks, and the netlist must give the same output trace,
# with no unknown output from the first edge under reset.
GATE_CASES := smoke evm_256qam_30db

gate: $(addprefix gate-,$(GATE_CASES))

gate-%: $(GATE)/files.f | $(RESULTS)
	@mkdir -p $(GATE)/$*/rtl $(GATE)/$*/netlist
	@status=PASS; \
	for run in rtl netlist; do \
	  $(PYTHON) dv/model/gen_case.py dv/tests/cases/$*.json $(GATE)/$*/$$run \
	    > $(GATE)/$*/$$run/gen.log 2>&1 || status=FAIL; \
	done; \
	if [ $$status = PASS ]; then \
	  $(call sim_gate,-f dv/tb/tb.f scripts/gate_ports.sv,$(SEED),+outdir=$(GATE)/$*/rtl \
	    +seed=$(SEED) +port_trace=$(GATE)/$*/rtl/ports.txt,pcn_gate_ports) \
	    > $(GATE)/$*/rtl/sim.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(PYTHON) dv/model/check.py $(GATE)/$*/rtl > $(GATE)/$*/rtl/check.log 2>&1 || status=FAIL; \
	fi; \
	if [ $$status = PASS ]; then \
	  $(call sim_gate,-f $(GATE)/files.f scripts/gate_ports.sv,$(SEED),+outdir=$(GATE)/$*/netlist \
	    +seed=$(SEED) +port_trace=$(GATE)/$*/netlist/ports.txt,pcn_gate_ports) \
	    > $(GATE)/$*/netlist/sim.log 2>&1 || status=FAIL; \
	fi; \
	$(PYTHON) scripts/gate_compare.py $(GATE)/$*/rtl $(GATE)/$*/netlist \
	  > $(GATE)/$*/compare.log 2>&1 || status=FAIL; \
	cat $(GATE)/$*/compare.log; \
	echo $$status > $(RESULTS)/gate-$*; \
	echo "gate-$*: $$status"

# -----------------------------------------------------------------------------
# Power: listen against 256QAM receive (outside continuous integration)
# -----------------------------------------------------------------------------
# The netlist runs each case from unknown state, and a third top dumps every
# net of the block over a window of cycles. The dump is written again with
# each net under the names of its cell pins, because the power tool annotates
# pins, so registers, clock-gate outputs, macro pins and combinational gates
# all carry their simulated activity.
#
# The listen window is 2,816 samples long, a whole number of AGC blocks (64
# samples), listen-history turns (256) and DC history periods (704), and it
# starts once the listen detector's sums are full. The receive window is the
# symbol period whose FFT input starts at cycle 36,500, in which the reader,
# FFT, estimator, equalizer, demapper and stream output each handle exactly
# one data symbol.
POWER_JOB_listen     := scripts/power_listen.json
POWER_JOB_receive    := dv/tests/cases/evm_256qam_30db.json
POWER_CYCLES_listen  := +vcd_from=16000 +vcd_to=27264
POWER_CYCLES_receive := +vcd_from=36500 +vcd_to=41620
POWER_MODES          := listen receive
POWER_JOBS           ?= 2
LIBERTY_DIR          := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_THREADS          ?= 2

# The two modes run side by side. The run fails on the ratio, and on a unit
# outside the listen set that draws power in LISTEN; both tables are printed
# either way.
power:
	@$(MAKE) --no-print-directory -j$(POWER_JOBS) $(foreach mode,$(POWER_MODES),$(POWER)/$(mode).txt)
	@status=0; \
	tclsh scripts/power_ratio.tcl $(POWER)/listen.txt $(POWER)/receive.txt || status=1; \
	$(PYTHON) scripts/power_units.py $(NETLIST) $(LIBERTY_DIR) $(POWER)/listen \
	  $(POWER)/receive || status=1; \
	exit $$status

$(POWER)/%.txt: $(POWER)/%.vcd
	@rm -f $@ $(POWER)/$*_instances.txt
	$(PYTHON) scripts/power_pins.py $(NETLIST) $< tb_top.u_dut $(POWER)/$*_pins.vcd \
	  > $(POWER)/$*_pins.log 2>&1 || { cat $(POWER)/$*_pins.log; exit 1; }
	NETLIST=$(NETLIST) VCD=$(POWER)/$*_pins.vcd MODE=$* OUT=$@ INSTANCES=$(POWER)/$*_instances.txt \
	  sta -threads $(STA_THREADS) -no_splash -exit scripts/power_mode.tcl \
	  > $(POWER)/$*_sta.log 2>&1 || { grep -v "^Warning" $(POWER)/$*_sta.log | tail -20; exit 1; }
	rm -f $< $(POWER)/$*_pins.vcd

# The dump is written under a temporary name and kept only when the window
# was reached, so that a failed run never leaves a dump behind for the next.
$(POWER)/%.vcd: $(GATE)/files.f
	@mkdir -p $(POWER)/$*
	@rm -f $@ $@.part
	$(PYTHON) dv/model/gen_case.py $(POWER_JOB_$*) $(POWER)/$* > $(POWER)/$*/gen.log 2>&1
	$(call sim_gate_dump,-f $(GATE)/files.f scripts/gate_ports.sv scripts/power_window.sv,$(SEED), \
	  +outdir=$(POWER)/$* +seed=$(SEED) +port_trace=$(POWER)/$*/ports.txt \
	  +vcd_file=$@.part +vcd_depth=1 $(POWER_CYCLES_$*),pcn_gate_ports,pcn_power_window) \
	  > $(POWER)/$*/sim.log 2>&1 || { tail -20 $(POWER)/$*/sim.log; rm -f $@.part; exit 1; }
	@grep "^activity window:" $(POWER)/$*/sim.log || { tail -20 $(POWER)/$*/sim.log; rm -f $@.part; exit 1; }
	@mv $@.part $@
