# Tellurite-MCE build targets; tool bindings come from tools/tools.mk

TOP      := tmc_top
RTL_F    := rtl/tmc_top.f
BUILD    := build
JOBS     ?= $(shell nproc)
ONLY     ?=

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gate.mk
include dv/tests.mk
include dv/coverage.mk
include formal/formal.mk

.PHONY: all ci lint elab test refmodel refmodel-test refmodel-smoke mutants clean

all: lint test elab

ci:
	bash dv/ci.sh

lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) -Mdir $(BUILD)/lint/obj
	slang --top $(TOP) -f $(RTL_F) --quiet

elab:
	@mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) --top $(TOP) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	@tail -3 $(BUILD)/elab/elab.log

refmodel:
	$(MAKE) -C dv/model lib BUILD=$(CURDIR)/$(BUILD)/model

refmodel-test:
	$(MAKE) -C dv/model test BUILD=$(CURDIR)/$(BUILD)/model

refmodel-smoke: refmodel
	$(MAKE) -C dv/model smoke-verilator BUILD=$(CURDIR)/$(BUILD)/model
	$(SIM_RUN) dv/model/dpi_smoke.f dpi_smoke_tb 1 $(BUILD)/model/smoke_sim.log $(CURDIR)/$(BUILD)/model/libtmc_model.so
	@grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/model/smoke_sim.log

$(BUILD)/regs/libtmc_regs_header.so: dv/regs/tmc_regs_header.c include/tmc_regs.h
	@mkdir -p $(dir $@)
	$(CC) -O2 -fPIC -shared -Iinclude -o $@ $<

$(BUILD)/dlane/libtmc_dlane_dpi.so: dv/unit/dlane/tmc_dlane_dpi.c dv/model/tmc_model.c dv/model/tmc_model.h
	@mkdir -p $(dir $@)
	$(CC) -O2 -fPIC -shared -Idv/model -o $@ dv/unit/dlane/tmc_dlane_dpi.c dv/model/tmc_model.c -llz4 -lz

CMF_DPI_SOURCES := dv/unit/cmf/tmc_cmf_tb.c dv/model/tmc_model.c dv/tests/cases/corpus.c

$(BUILD)/cmf/libtmc_cmf_dpi.so: $(CMF_DPI_SOURCES) dv/model/tmc_model.h dv/tests/cases/corpus.h
	@mkdir -p $(dir $@)
	$(CC) -O2 -fPIC -shared -Idv/model -o $@ $(CMF_DPI_SOURCES) -llz4 -lz

test: refmodel $(BUILD)/regs/libtmc_regs_header.so $(BUILD)/dlane/libtmc_dlane_dpi.so \
      $(BUILD)/cmf/libtmc_cmf_dpi.so
	python3 dv/regress.py --sim $(SIM_RUN) --build $(BUILD)/test --jobs $(JOBS) --only '$(ONLY)'

mutants: refmodel
	python3 dv/mutants.py run --sim $(SIM_RUN) --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
