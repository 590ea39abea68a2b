# Top-level tests. Included by the Makefile after tools/tools.mk, so BUILD,
# JOBS, ONLY and SIM_RUN are set.

TB_TESTS   := dv/tests/top_tests.txt
TB_BUILD   := $(BUILD)/tb
TB_MODEL   := $(BUILD)/model/libtmc_model.a
TB_VERILOG := $(TB_BUILD)/verilator/vtb
TB_ENV_BIN := $(TB_BUILD)/verilator/venv

# Warnings do not stop this build, because make lint reports them.
TB_VFLAGS  := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal --x-initial unique \
              --x-assign unique -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

.PHONY: test-top test-top-verilator seeds

test-top: refmodel
	python3 dv/regress.py --sim $(SIM_RUN) --manifest $(TB_TESTS) --build $(TB_BUILD)/sim \
		--jobs $(JOBS) --only '$(ONLY)'

# One test over a range of seeds, outside CI:
# make seeds TEST=abort FIRST=1 COUNT=20 JOBS=3
# make seeds LIST=dv/tests.txt TEST=dlane_unit FIRST=2 COUNT=10
FIRST ?= 1
COUNT ?= 20
LIST  ?= $(TB_TESTS)

seeds: test-inputs
	@test -n '$(TEST)' || (echo 'seeds: name a test, for example TEST=abort'; exit 2)
	python3 dv/seeds.py --sim $(SIM_RUN) --manifest $(LIST) --build $(TB_BUILD)/seeds \
		--test '$(TEST)' --first $(FIRST) --count $(COUNT) --jobs $(JOBS)

TB_SOURCES := $(wildcard rtl/*.sv rtl/common/*.sv rtl/*.f dv/tb/* dv/tests/*.sv dv/tests/*.svh \
              dv/model/tmc_model_pkg.sv)

$(TB_MODEL): | refmodel

$(TB_VERILOG): $(TB_MODEL) $(TB_SOURCES)
	@mkdir -p $(TB_BUILD)/verilator
	verilator $(TB_VFLAGS) -f dv/tb/tb.f --top tb -Mdir $(TB_BUILD)/verilator/obj -o ../vtb \
		$(abspath $(TB_MODEL)) -LDFLAGS "-llz4 -lz" > $(TB_BUILD)/verilator/build.log 2>&1 \
		|| (tail -40 $(TB_BUILD)/verilator/build.log; exit 1)

$(TB_ENV_BIN): $(TB_MODEL) $(TB_SOURCES)
	@mkdir -p $(TB_BUILD)/verilator
	verilator $(TB_VFLAGS) -f dv/tb/tb_env_check.f --top tb_env_check \
		-Mdir $(TB_BUILD)/verilator/env_obj -o ../venv $(abspath $(TB_MODEL)) \
		-LDFLAGS "-llz4 -lz" > $(TB_BUILD)/verilator/env_build.log 2>&1 \
		|| (tail -40 $(TB_BUILD)/verilator/env_build.log; exit 1)

# Runs the manifest's rows on the Verilator builds, one line per test.
# random-init:N becomes Verilator's random start with seed N, and a total row
# reads the logs of the rows before it.
test-top-verilator: $(TB_VERILOG) $(TB_ENV_BIN)
	@mkdir -p $(TB_BUILD)/verilator
	@passed=0; failed=0; \
	while read -r name filelist top seed kind extra; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  case "$$filelist:$$top" in \
	    *:tb) binary=$(TB_VERILOG) ;; \
	    *:tb_env_check) binary=$(TB_ENV_BIN) ;; \
	    total:*) binary="python3 $$top" ;; \
	    *) continue ;; \
	  esac; \
	  echo "$$name" | grep -Eq '$(ONLY)' || continue; \
	  case "$$filelist" in total) args= ;; *) args="+verilator+seed+$$seed" ;; esac; \
	  for word in $$extra; do \
	    case "$$filelist:$$word" in \
	      total:*) args="$$args $(TB_BUILD)/verilator/$$word.log" ;; \
	      *:+*) args="$$args $$word" ;; \
	      *:random-init:*) args="$$args +verilator+rand+reset+2 +verilator+seed+$${word#random-init:}" ;; \
	    esac; \
	  done; \
	  log=$(TB_BUILD)/verilator/$$name.log; \
	  if $$binary $$args > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
	    echo "PASS $$name"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL $$name ($$log)"; failed=$$((failed + 1)); \
	  fi; \
	  grep '^FIGURE' $$log | sed 's/^/    /'; \
	done < $(TB_TESTS); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# the model and DPI libraries that make test and make coverage load, built once
# before CI starts both
.PHONY: test-inputs
test-inputs: refmodel $(BUILD)/regs/libtmc_regs_header.so $(BUILD)/dlane/libtmc_dlane_dpi.so \
             $(BUILD)/cmf/libtmc_cmf_dpi.so
