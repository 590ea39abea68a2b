# unit layouts, included by the Makefile after synth.mk

PNR_UNITS   := tmc_axi_rd tmc_axi_wr tmc_sched tmc_ctl tmc_clane tmc_dlane
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 4
PNR_CONFIG  := $(CURDIR)/syn/config.mk
PNR_REPORT  := syn/pnr_report.py
PNR_EXE     := $(shell command -v laypnr)
PNR_RESULTS  = $(CURDIR)/$(PNR_DIR)/$(1)/results/asap7/$(1)/base

PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) \
  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE)

.PHONY: pnr pnr-report pnr-trials $(addprefix pnr-,$(PNR_UNITS))
.SECONDARY: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/synth/netlist.v $(PNR_DIR)/$(unit)/route.done)

# synthesis of one unit, with its stages for the proof
$(PNR_DIR)/%/synth/netlist.v: $(RTL_F) $(SYNTH_SDC) $(SYNTH_SCRIPT) tools/pnr_synth.tcl $(SYNTH_SOURCES)
	@mkdir -p $(@D)
	@echo "synthesis of $*, log in $(@D).log"
	@$(SYNTH_ENV) SYNTH_THREADS=$(PNR_CORES) gatesyn tools/pnr_synth.tcl $* $(RTL_F) $(@D) $(SYNTH_SDC) $(@D)/stages \
	  > $(@D).log 2>&1 || (grep -E '^ERROR' $(@D).log; exit 1)
	@cp $(@D)/$*.v $@

# The flow's own synthesis is skipped. The netlist is put where the flow
# expects its output, and make -o keeps the flow from rebuilding it.
$(PNR_DIR)/%/route.done: $(PNR_DIR)/%/synth/netlist.v $(PNR_CONFIG) $(wildcard syn/macros.mk) \
  syn/tmc_top.sdc syn/time_reset.tcl syn/signoff.tcl
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@test -n "$(PNR_EXE)" || (echo "laypnr is not on the path"; exit 1)
	@rm -rf $(PNR_DIR)/$*/results $(PNR_DIR)/$*/logs $(PNR_DIR)/$*/reports $(PNR_DIR)/$*/objects
	@mkdir -p $(call PNR_RESULTS,$*)
	@cp $< $(call PNR_RESULTS,$*)/1_2_yosys.v
	@cp syn/tmc_top.sdc $(call PNR_RESULTS,$*)/1_2_yosys.sdc
	@echo "layout of $*, log in $(PNR_DIR)/$*/flow.log"
	@$(call PNR_FLOW,$*) -o $(call PNR_RESULTS,$*)/1_2_yosys.v -o $(call PNR_RESULTS,$*)/1_2_yosys.sdc finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || (tail -30 $(PNR_DIR)/$*/flow.log; exit 1)
	@touch $@

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_DIR)/%/route.done
	python3 $(PNR_REPORT) --build $(PNR_DIR) $*

# The units run one after another, because each layout takes PNR_CORES
# threads. A unit that fails does not stop the others.
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$unit/route.done || status=1; done; \
	python3 $(PNR_REPORT) --build $(PNR_DIR) $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	exit $$status

pnr-report:
	python3 $(PNR_REPORT) --build $(PNR_DIR) $(PNR_UNITS)

# one tmc_ram_1r1w laid out alone, as one array and as a hash bank
PNR_TRIALS := tmc_ram_trial_one tmc_ram_trial_bank

pnr-trials:
	@status=0; for unit in $(PNR_TRIALS); do \
	  $(MAKE) --no-print-directory RTL_F=syn/ram_trial.f $(PNR_DIR)/$$unit/route.done || status=1; done; \
	python3 $(PNR_REPORT) --build $(PNR_DIR) $(PNR_TRIALS) || status=1; \
	exit $$status
