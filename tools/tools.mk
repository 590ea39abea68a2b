# tool bindings for the Makefile; nothing outside tools/ names these tools

SIM_RUN     := $(CURDIR)/tools/sim.sh
SYNTH_LINT  := gatesyn lint --rules chip --no-latches --check-all
SYNTH_TOOL  := gatesyn
PNR_TOOL    := laypnr
EQUIV_TOOL  := eqcheck

tool-versions:
	@poppy --version | head -1
	@gatesyn --version | head -1
	@laypnr -version 2>&1 | head -1
	@eqcheck --version | head -1
