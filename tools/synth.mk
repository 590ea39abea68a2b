# synthesis targets, included by the Makefile after TOP, RTL_F and BUILD

SYNTH_SCRIPT    := tools/synth.tcl
SYNTH_SDC       := syn/tmc_top.sdc
SYNTH_DIR       := $(BUILD)/synth
SYNTH_GOAL      ?= balanced
SYNTH_THREADS   ?= 3
SYNTH_UNITS_DIR := $(SYNTH_DIR)/units-$(SYNTH_GOAL)

SYNTH_UNITS := tmc_axi_rd tmc_axi_wr tmc_ctl tmc_sched tmc_clane tmc_dlane \
  tmc_regs tmc_queue_mgr tmc_desc_fetch tmc_cpl_writer \
  tmc_dispatch tmc_job_table tmc_ras \
  tmc_cmf tmc_cmf_pbuf tmc_cmf_hash tmc_cmf_scan tmc_cmf_select tmc_cmf_extend tmc_cmf_measure \
  tmc_cenc tmc_clane_pack tmc_classify \
  tmc_dparse tmc_dcopy tmc_dibuf tmc_dobuf tmc_dcrc tmc_dwrite tmc_dsegq

# the RAM macros come from the layout flow's platform folder
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
include syn/macros.mk

SYNTH_SOURCES := $(filter-out -f,$(shell grep -hv '^[[:space:]]*\(#\|//\|$$\)' $(RTL_F) rtl/macros/macros.f 2>/dev/null))
SYNTH_ENV     := SYNTH_KEEP='$(SYNTH_UNITS)' SYNTH_GOAL=$(SYNTH_GOAL) \
  SYNTH_MACRO_LIBS='$(strip $(ADDITIONAL_LIBS))' SYNTH_MACRO_LEFS='$(strip $(ADDITIONAL_LEFS))' \
  $(if $(SYNTH_MEMORY_MAX_BITS),SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS))
SYNTH_HEADER  := $(shell printf '%-16s %8s %10s %8s %8s %8s  %s' unit cells area period estimate slack 'worst path')

.PHONY: synth synth-units

synth:
	@mkdir -p $(SYNTH_DIR)/$(TOP)
	@echo "synthesis of $(TOP), log in $(SYNTH_DIR)/$(TOP).log"
	@$(SYNTH_ENV) SYNTH_THREADS=$(SYNTH_THREADS) gatesyn $(SYNTH_SCRIPT) $(TOP) $(RTL_F) $(SYNTH_DIR)/$(TOP) $(SYNTH_SDC) \
	  > $(SYNTH_DIR)/$(TOP).log 2>&1 || (grep -E '^ERROR' $(SYNTH_DIR)/$(TOP).log; exit 1)
	@echo '$(SYNTH_HEADER)'
	@cat $(SYNTH_DIR)/$(TOP)/summary.txt
	@grep -h 'FLOW-040' $(SYNTH_DIR)/$(TOP).log

# One thread a unit, so that make -j3 stays on three cores. A unit that does
# not build gets a line saying so, and the target fails after the table.
$(SYNTH_UNITS_DIR)/%/summary.txt: $(RTL_F) $(SYNTH_SDC) $(SYNTH_SCRIPT) $(SYNTH_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@
	@$(SYNTH_ENV) SYNTH_THREADS=1 gatesyn $(SYNTH_SCRIPT) $* $(RTL_F) $(@D) $(SYNTH_SDC) > $(@D).log 2>&1 \
	  || printf '%-16s failed: %s\n' $* "$$(grep -m1 '^ERROR' $(@D).log)" > $@

synth-units: $(foreach unit,$(SYNTH_UNITS),$(SYNTH_UNITS_DIR)/$(unit)/summary.txt)
	@echo '$(SYNTH_HEADER)' > $(SYNTH_UNITS_DIR)/timing_report.txt
	@cat $^ >> $(SYNTH_UNITS_DIR)/timing_report.txt
	@cat $(SYNTH_UNITS_DIR)/timing_report.txt
	@! grep -q ' failed: ' $(SYNTH_UNITS_DIR)/timing_report.txt
