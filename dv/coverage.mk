# Line, branch and cover-point coverage in Verilator. Included by the Makefile
# after dv/tests.mk, so BUILD, JOBS and ONLY are set.

COV_BUILD := $(BUILD)/coverage
COV_JOBS  ?= $(JOBS)
COV_TOP_JOBS ?= $(COV_JOBS)

.PHONY: coverage coverage-report

coverage: refmodel $(BUILD)/regs/libtmc_regs_header.so $(BUILD)/dlane/libtmc_dlane_dpi.so \
          $(BUILD)/cmf/libtmc_cmf_dpi.so
	python3 dv/coverage.py --build $(COV_BUILD) --jobs $(COV_JOBS) --top-jobs $(COV_TOP_JOBS) \
		--only '$(ONLY)'

# figures again from the data of the last run, without building or running
coverage-report:
	python3 dv/coverage.py --build $(COV_BUILD) --only '$(ONLY)' --report-only
