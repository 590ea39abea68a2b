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
FORMAL_TASKS_fill := prove cover dict
FORMAL_EXTRA_TASKS :=

# read path from every requester's own ports, through the top's border registers
FORMAL_PROOFS += rd_burst
FORMAL_SIMS += tmc_fv_rd_burst_tb
FORMAL_TASKS_rd_burst := prove cover

# 16 KB and 64 KB jobs only to idle compression lanes, the reservation order, and job IDs the lane does not hold
FORMAL_PROOFS += disp
FORMAL_SIMS += tmc_fv_disp_tb
FORMAL_TASKS_disp := idle ids cover

# tasks of a proof file that CI runs: those named above, or all of its [tasks]
formal_tasks = $(or $(FORMAL_TASKS_$1),$(shell awk '/^\[/ { t = ($$0 == "[tasks]"); next } \
	t && NF { sub(/:.*/, "", $$1); print $$1 }' formal/$1.sby))

FORMAL_TASK_TARGETS := $(foreach proof,$(FORMAL_PROOFS),$(addprefix formal-$(proof).,$(call formal_tasks,$(proof))))
FORMAL_SIM_TARGETS := $(addprefix formal-sim.,$(FORMAL_SIMS))

# Every task and twin is a target of its own, and runs in one of the job slots
# that CI shares between its steps (dv/regress.py --hold). The longest tasks
# come first and take a freed slot ahead of the rest.
FORMAL_LONG := formal-fill.dict formal-disp.cover formal-disp.ids formal-ddecode.op formal-ddecode_time.stall formal-ddecode.push \
	formal-once.cover formal-once.prove formal-axi_rd.counts formal-axi_rd.order
FORMAL_HOLD = python3 $(CURDIR)/dv/regress.py --hold $(if $(filter $1,$(FORMAL_LONG)),--long)

.PHONY: formal formal-proofs formal-sim $(addprefix formal-,$(FORMAL_PROOFS)) $(FORMAL_TASK_TARGETS) \
	$(FORMAL_SIM_TARGETS) $(FORMAL_EXTRA_TASKS)

formal: formal-proofs formal-sim

formal-proofs: $(filter $(FORMAL_LONG),$(FORMAL_TASK_TARGETS)) $(FORMAL_TASK_TARGETS) \
	$(addprefix formal-,$(FORMAL_PROOFS))

formal-sim: $(FORMAL_SIM_TARGETS)

$(foreach proof,$(FORMAL_PROOFS),$(eval formal-$(proof): $(filter formal-$(proof).%,$(FORMAL_TASK_TARGETS))))

# a proof file in which no task is found fails rather than proving nothing
$(foreach proof,$(FORMAL_PROOFS),$(if $(call formal_tasks,$(proof)),,$(eval formal-$(proof): ; \
	@echo "formal/$(proof).sby: no task found"; exit 1)))

# One task to each sby call, on one process, so that the time limit of a task
# counts only its own run. abc stalls on a long TMPDIR, so proofs run with the
# short one. Each task names its own work folder, because tasks sharing a
# prefix also share one status database, and two tasks of a file that wrote
# it at the same time could stop one of them without a verdict.
$(FORMAL_TASK_TARGETS) $(FORMAL_EXTRA_TASKS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && TMPDIR=/tmp MAKEFLAGS= $(call FORMAL_HOLD,formal-$*) sby -f -j 1 \
		-d $(abspath $(FORMAL_BUILD))/$(basename $*)_$(subst .,,$(suffix $*)) \
		$(basename $*).sby $(subst .,,$(suffix $*)) \
		> $(abspath $(FORMAL_BUILD))/$*.log 2>&1 \
		|| (echo "formal-$*: failed, last lines of its log:"; \
			tail -n 25 $(abspath $(FORMAL_BUILD))/$*.log; exit 1)
	@grep -E '\] DONE' $(FORMAL_BUILD)/$*.log

$(FORMAL_SIM_TARGETS): formal-sim.%:
	@mkdir -p $(FORMAL_BUILD)/sim
	@$(call FORMAL_HOLD,) $(SIM_RUN) formal/sim/$*.f $* $(FORMAL_SEED) $(FORMAL_BUILD)/sim/$*.log \
		+seed=$(FORMAL_SEED); \
	code=$$?; \
	grep -E '^TEST (PASSED|FAILED)' $(FORMAL_BUILD)/sim/$*.log || echo "TEST FAILED $*"; \
	if [ $$code -ne 0 ] || ! grep -q '^TEST PASSED' $(FORMAL_BUILD)/sim/$*.log; then \
		grep -m5 -E 'ERROR|FATAL' $(FORMAL_BUILD)/sim/$*.log; exit 1; \
	fi

# equivalence of surviving mutant M01, outside make formal (about half an hour)
.PHONY: formal-m01
formal-m01:
	bash formal/m01_equiv.sh $(abspath $(FORMAL_BUILD))/m01

# equivalence of surviving mutant M62, outside make formal
.PHONY: formal-m62
formal-m62:
	bash formal/m62_equiv.sh $(abspath $(FORMAL_BUILD))/m62

# equivalence of surviving parser mutants M80 and M81, outside make formal
.PHONY: formal-m80 formal-m81
formal-m80 formal-m81: formal-m%:
	bash formal/dparse_equiv.sh M$* $(abspath $(FORMAL_BUILD))/m$*
