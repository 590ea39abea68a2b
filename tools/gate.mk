# gate-level runs of the synthesized top, included after synth.mk

# the netlist holds the RAM macros as cells, so their models are added

GATE_DIR     := $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_PACKAGES = $(filter %_pkg.sv,$(SYNTH_SOURCES))
GATE_RAMS     = $(filter rtl/macros/%.sv,$(SYNTH_SOURCES))
GATE_TIMEOUT ?= 14400

.PHONY: gate-smoke gate-reset

$(GATE_DIR)/netlist.f: $(GATE_NETLIST) $(RTL_F)
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@test -f $(GATE_NETLIST) || (echo "no netlist $(GATE_NETLIST): run make synth"; exit 1)
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_PACKAGES) $(GATE_RAMS) $(abspath $(GATE_NETLIST)) $(GATE_CELLS) > $@

gate-reset: $(GATE_DIR)/netlist.f
	@echo "reset from unknown values, log in $(GATE_DIR)/reset.log"
	@/usr/bin/time -f 'gate-reset: %e s, %M KB' $(SIM_RUN) $(GATE_DIR)/netlist.f tb_gate_reset 1 $(GATE_DIR)/reset.log \
	  dv/gate/tb_gate_reset.sv -nospecify
	@grep -q '^TEST PASSED' $(GATE_DIR)/reset.log || (tail -20 $(GATE_DIR)/reset.log; exit 1)
	@grep '^TEST' $(GATE_DIR)/reset.log

# any top-level test on the netlist: make gate-top-NAME [GATE_SEED=N]
GATE_SEED ?= 1

gate-top-%: $(GATE_DIR)/netlist.f refmodel
	@echo "top_$* on the netlist, log in $(GATE_DIR)/$*.log"
	@/usr/bin/time -f 'gate-top-$*: %e s, %M KB' timeout $(GATE_TIMEOUT) $(SIM_RUN) $(GATE_DIR)/netlist.f tb $(GATE_SEED) \
	  $(GATE_DIR)/$*.log -f dv/gate/tb_top.f $(CURDIR)/$(BUILD)/model/libtmc_model.so +SEED=$(GATE_SEED) +TEST=$* -nospecify
	@grep -q '^TEST PASSED' $(GATE_DIR)/$*.log || (tail -20 $(GATE_DIR)/$*.log; exit 1)
	@grep '^TEST' $(GATE_DIR)/$*.log

gate-smoke: gate-top-smoke
