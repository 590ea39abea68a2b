# Formal proofs and their simulation twins. Included by the Makefile after
# tools/tools.mk, so BUILD and SIM_RUN are set.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := fifo reg_slice axi_rd axi_wr job_table ddecode ddecode_time once cpl_once fill
FORMAL_SIMS := tmc_fv_common_tb tmc_fv_axi_tb tmc_fv_job_table_tb tmc_fv_ddecode_tb tmc_fv_once_tb \
	tmc_fv_cpl_once_tb tmc_fv_fill_tb
FORMAL_SEED ?= 1

# tasks of a proof file that must pass; a file not named here runs all its tasks
FORMAL_TASKS_ddecode := input push queue op lines cover
FORMAL_TASKS_ddecode_time := stall cycle
FORMAL_TASKS_fill := prove cover

# read path from every requester's own ports, through the top's border registers
FORMAL_PROOFS += rd_burst
FORMAL_SIMS += tmc_fv_rd_burst_tb
FORMAL_TASKS_rd_burst := prove cover

.PHONY: formal formal-proofs formal-sim $(addprefix formal-,$(FORMAL_PROOFS))

formal: formal-proofs formal-sim

formal-proofs: $(addprefix formal-,$(FORMAL_PROOFS))

# abc stalls on a long TMPDIR, so proofs run with the short one
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && TMPDIR=/tmp sby -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby $(FORMAL_TASKS_$*) \
		> $(abspath $(FORMAL_BUILD))/$*.log 2>&1 \
		|| (grep -E 'DONE|failed|ERROR' $(abspath $(FORMAL_BUILD))/$*.log; exit 1)
	@grep -E '\] DONE' $(FORMAL_BUILD)/$*.log

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@for top in $(FORMAL_SIMS); do \
		$(SIM_RUN) formal/sim/$$top.f $$top $(FORMAL_SEED) $(FORMAL_BUILD)/sim/$$top.log \
			+seed=$(FORMAL_SEED); \
		code=$$?; \
		grep -E '^TEST (PASSED|FAILED)' $(FORMAL_BUILD)/sim/$$top.log || echo "TEST FAILED $$top"; \
		if [ $$code -ne 0 ] || ! grep -q '^TEST PASSED' $(FORMAL_BUILD)/sim/$$top.log; then \
			grep -m5 -E 'ERROR|FATAL' $(FORMAL_BUILD)/sim/$$top.log; exit 1; \
		fi; \
	done

# equivalence of surviving mutant M01, outside make formal (about half an hour)
.PHONY: formal-m01
formal-m01:
	bash formal/m01_equiv.sh $(abspath $(FORMAL_BUILD))/m01
