# =============================================================================
# impl.mk : unit synthesis, layout and equivalence
# =============================================================================

# Units of the top level, largest first, so that the longest layout starts
# at once under make -j2. A shorter list may be given on the command line,
# as PNR_UNITS="pcn_csr pcn_llr_out".
PNR_UNITS := pcn_fine_sync pcn_fft pcn_chest pcn_listen pcn_condition_search pcn_condition \
             pcn_sequencer pcn_mrc pcn_nco pcn_track pcn_ifo pcn_frontend pcn_reader \
             pcn_capture pcn_csr pcn_demap pcn_specbuf pcn_llr_out pcn_job_queue
UNIT      ?=

# A unit that is built from a module with other parameters than its
# defaults. pcn_condition serves the reader at its defaults and the four
# search ports as pcn_condition_search, in pairs over eight passes.
UNIT_MODULE_pcn_condition_search := pcn_condition
UNIT_PARAMS_pcn_condition_search := in_t=pcn_pkg::pcn_cap_pair_rsp_t \
                                    out_t=pcn_pkg::pcn_cond_pair_rsp_t Passes=8
unit_module = $(or $(UNIT_MODULE_$(1)),$(1))
UNIT_SYN  := $(BUILD)/synth_unit
PNR_DIR   := $(BUILD)/pnr
PNR_SLOTS := 2

.PHONY: pnr pnr-all pnr-table equivalence eq-table

# -----------------------------------------------------------------------------
# Synthesis of one unit at full size
# -----------------------------------------------------------------------------
synth-unit-%: | $(BUILD)
	@mkdir -p $(UNIT_SYN)
	$(call synth_unit,$(UNIT_SYN)/$*,$(RTL_F),$*,$(call unit_module,$*),$(UNIT_PARAMS_$*)) \
	  > $(UNIT_SYN)/$*.log 2>&1 || \
	  { tail -40 $(UNIT_SYN)/$*.log; exit 1; }
	@cat $(UNIT_SYN)/$*/synth_report.txt

# -----------------------------------------------------------------------------
# Layout of each unit, from its synthesized netlist, at both corners
# -----------------------------------------------------------------------------
# One configuration and one set of constraints serve every unit. Each run
# starts from an empty folder. make pnr lays out every unit of PNR_UNITS and
# make pnr UNIT=NAME one unit; both then judge the reports of the layout.
ifeq ($(strip $(UNIT)),)
pnr: pnr-all
else
pnr: pnr-$(UNIT)
endif

# A layout holds one of PNR_SLOTS lock files while it runs, so that at most
# two run at once under any -j. make -j2 pnr keeps both busy.
layout-%: synth-unit-%
	rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@slot=0; while :; do \
	  exec 9> $(PNR_DIR)/slot$$slot.lock; flock -n 9 && break; \
	  slot=$$(( (slot + 1) % $(PNR_SLOTS) )); [ $$slot -ne 0 ] || sleep 10; \
	done; \
	echo "layout of $* in slot $$slot"; \
	$(call pnr_flow,$*,$(CURDIR)/syn/config.mk,$(CURDIR)/$(PNR_DIR)/$*,$(CURDIR)/$(UNIT_SYN)/$*/$*.v) \
	  > $(PNR_DIR)/$*.log 2>&1 || { tail -40 $(PNR_DIR)/$*.log; exit 1; }

pnr-%: layout-%
	$(PYTHON) scripts/layout_table.py $(BUILD) $*

pnr-all: $(addprefix layout-,$(PNR_UNITS))
	$(PYTHON) scripts/layout_table.py $(BUILD) $(PNR_UNITS)

pnr-table:
	$(PYTHON) scripts/layout_table.py $(BUILD) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Equivalence of each unit's routed netlist with its RTL
# -----------------------------------------------------------------------------
# The routed netlist is proved with the stages of the synthesis it came from,
# so the netlist that entered the layout must be that synthesis's own. A unit
# laid out at reduced size names its full-size synthesized netlist instead,
# as EQ_NETLIST_<unit>.
EQ_DIR := $(BUILD)/eq
eq_netlist = $(or $(EQ_NETLIST_$(1)),$(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v)

eq-%:
	cmp $(UNIT_SYN)/$*/$*.v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	$(call eq_unit,$*,$(call eq_netlist,$*),$(UNIT_SYN)/$*/stages,$(EQ_DIR)/$*,$(call unit_module,$*),$(UNIT_PARAMS_$*))

# Split proof: the RTL against the synthesized netlist, with its stages, and
# that netlist against the routed one, for a unit whose single proof ends
# without an answer. No unit needs it at present.
EQ_SPLIT_UNITS ?=

eq-split-%:
	cmp $(UNIT_SYN)/$*/$*.v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	$(call eq_split,$*,$(call eq_netlist,$*),$(UNIT_SYN)/$*/$*.v,$(UNIT_SYN)/$*/stages,$(EQ_DIR)/$*,$(call unit_module,$*),$(UNIT_PARAMS_$*))

eq_target = $(if $(filter $(1),$(EQ_SPLIT_UNITS)),eq-split-$(1),eq-$(1))

equivalence: $(foreach unit,$(PNR_UNITS),$(call eq_target,$(unit)))
	@cat $(foreach unit,$(PNR_UNITS),$(EQ_DIR)/$(unit)/result.txt)

eq-table:
	@for unit in $(PNR_UNITS); do \
	  cat $(EQ_DIR)/$$unit/result.txt 2> /dev/null || echo "$$unit fail no result"; \
	done | tee $(EQ_DIR)/table.txt
	@! grep -qv " pass " $(EQ_DIR)/table.txt

# -----------------------------------------------------------------------------
# Timing of the routed units together, both corners
# -----------------------------------------------------------------------------
# The top level's own logic is synthesized with the units kept, and each
# unit is then replaced by its routed netlist and parasitics. pcn_job_queue
# lies inside pcn_sequencer and is timed there.
BLOCK_DIR    := $(BUILD)/sta_top
BLOCK_UNITS  := $(filter-out pcn_job_queue,$(PNR_UNITS))
BLOCK_GLUE   := $(BLOCK_DIR)/glue/pcn_rx_top.v
block_module  = $(sort $(foreach unit,$(BLOCK_UNITS),$(call unit_module,$(unit))))
unit_result   = $(CURDIR)/$(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.$(2)

.PHONY: sta-top

$(BLOCK_GLUE): $(RTL_F) $(shell grep -v '^ *//' $(RTL_F)) syn/pcn_rx_top.sdc | $(BUILD)
	@mkdir -p $(BLOCK_DIR)
	$(call synth_glue,$(BLOCK_DIR)/glue,$(RTL_F),$(block_module)) > $(BLOCK_DIR)/glue.log 2>&1 || \
	  { tail -40 $(BLOCK_DIR)/glue.log; exit 1; }

sta-top: $(BLOCK_GLUE)
	rm -rf $(BLOCK_DIR)/flow $(BLOCK_DIR)/summary.txt $(BLOCK_DIR)/paths.txt
	$(PYTHON) scripts/block_netlist.py $(BLOCK_GLUE) $(BLOCK_DIR)/pcn_rx_top.v $(BLOCK_DIR)/units.txt \
	  $(foreach unit,$(BLOCK_UNITS),$(unit)=$(call unit_module,$(unit)):$(call unit_result,$(unit),v):$(call unit_result,$(unit),spef))
	BLOCK_NETLIST=$(CURDIR)/$(BLOCK_DIR)/pcn_rx_top.v BLOCK_UNITS=$(CURDIR)/$(BLOCK_DIR)/units.txt \
	BLOCK_SUMMARY=$(CURDIR)/$(BLOCK_DIR)/summary.txt BLOCK_PATHS=$(CURDIR)/$(BLOCK_DIR)/paths.txt \
	  $(call block_timing,$(CURDIR)/syn/block_timing.tcl,$(CURDIR)/$(BLOCK_DIR)/flow) \
	  > $(BLOCK_DIR)/timing.log 2>&1
	@cat $(BLOCK_DIR)/paths.txt 2> /dev/null || true
	$(PYTHON) scripts/block_table.py $(BLOCK_DIR)/summary.txt $(BLOCK_DIR)/units.txt
