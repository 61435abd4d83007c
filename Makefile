# Lint, tests and mutants of the switching subsystem; build output goes to build/

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
MAKEFLAGS += --no-print-directory

TOP := tg_switch
BUILDS := 32 8 4
BUILD := build
RESULTS := $(BUILD)/results

VERILATOR ?= verilator
# The generated C++ of the larger testbenches takes many minutes at the
# default optimisation, and the tests run a few seconds either way
VERILATOR_BUILD_FLAGS ?= --MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
SLANG ?= slang
PYTHON ?= python3
MUTANT_JOBS ?= 4

KNOWN_ISSUES := dv/known_issues.txt
LINT_WAIVERS := rtl/lint_waivers.vlt
CHK_LIST := rtl/tg_chk.f

# Unit tests: dv/unit/<name>/ holds sim.f and tb_<name>.sv
UNIT_DIRS := $(wildcard dv/unit/*/)
UNIT_NAMES := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))

# Top-level case driver
TOP_DRIVER := dv/scripts/run_top.py

.PHONY: all lint test elab mutants synth clean test-clean test-summary top-cases
all: lint test

include tools/tools.mk

# Lint

.PHONY: $(addprefix lint-,$(BUILDS))
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $*-port build"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f rtl/$(TOP)_$*.f -f $(CHK_LIST)
	$(SLANG) --quiet --top $(TOP) -f rtl/$(TOP)_$*.f -f $(CHK_LIST)

# Unit tests
#
# Each test leaves one line in $(RESULTS): its name and pass or fail. A test
# passes only if it builds, exits 0 and closes with "<name>: N passed, 0 failed"
# with N above zero; any other ending, a missing file included, is a failure.

UNIT_RESULTS := $(addprefix $(RESULTS)/unit-,$(addsuffix .result,$(UNIT_NAMES)))

.PHONY: $(UNIT_RESULTS)
$(UNIT_RESULTS): $(RESULTS)/unit-%.result: | test-clean
	@mkdir -p $(BUILD)/unit/$* $(RESULTS)
	@log=$(BUILD)/unit/$*/test.log; status=fail; \
	if [ ! -f dv/unit/$*/sim.f ] || [ ! -f dv/unit/$*/tb_$*.sv ]; then \
	  echo "dv/unit/$*: sim.f or tb_$*.sv missing" > $$log; \
	elif $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 $(VERILATOR_BUILD_FLAGS) --top-module tb_$* \
	       -f dv/unit/$*/sim.f -Mdir $(BUILD)/unit/$* -LDFLAGS -lz > $$log 2>&1 \
	     && $(BUILD)/unit/$*/Vtb_$* +seed=1 >> $$log 2>&1 \
	     && grep -Eq '^$*: [1-9][0-9]* passed, 0 failed$$' $$log; then \
	  status=pass; \
	fi; \
	echo "unit/$* $$status" > $@; \
	echo "unit/$*: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

# Top-level cases
#
# The driver runs one case a call ("$(TOP_DRIVER) CASE --build DIR") and names
# its cases in run_top.CASES. The cases run one after another because they
# share the driver's build of each port count. A case passes only if the
# driver exits 0 and closes with "CASE: N passed, 0 failed", N above zero. A
# case named in $(KNOWN_ISSUES) still runs and is reported.

top-cases: | test-clean
	@mkdir -p $(BUILD)/top $(RESULTS)
	@if [ ! -f $(TOP_DRIVER) ]; then \
	  echo "top/driver fail" > $(RESULTS)/top-driver.result; \
	  echo "top: $(TOP_DRIVER) missing, counted as a failure"; \
	elif ! cases=$$($(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); \
	       import run_top; print(" ".join(run_top.CASES))' 2> $(BUILD)/top/list.log) \
	     || [ -z "$$cases" ]; then \
	  echo "top/list fail" > $(RESULTS)/top-list.result; \
	  echo "top: no case list from the driver (log $(BUILD)/top/list.log)"; \
	else \
	  for case in $$cases; do \
	    log=$(BUILD)/top/$$case.log; status=fail; \
	    if $(PYTHON) -B $(TOP_DRIVER) $$case --build $(CURDIR)/$(BUILD)/dv > $$log 2>&1 \
	       && grep -Eq "^$$case: [1-9][0-9]* passed, 0 failed$$" $$log; then \
	      status=pass; \
	    fi; \
	    echo "top/$$case $$status" > $(RESULTS)/top-$$case.result; \
	    echo "top/$$case: $$status (log $$log)"; \
	    if [ $$status = fail ]; then tail -n 20 $$log; fi; \
	  done; \
	fi

# Checker self-test: the recorded run of a case with trailers, PTP correction
# and CPU copies, moved by one cycle, must fail every stamp it moves.

CHECK_SELFTEST_RUN := $(BUILD)/dv/runs/ptp_timestamp

.PHONY: checker-selftest
checker-selftest: top-cases
	@mkdir -p $(BUILD)/top $(RESULTS)
	@log=$(BUILD)/top/checker-selftest.log; status=fail; \
	if $(PYTHON) -B dv/scripts/selftest_check.py $(CHECK_SELFTEST_RUN) > $$log 2>&1 \
	   && grep -Eq '^checker-selftest: [1-9][0-9]* passed, 0 failed$$' $$log; then \
	  status=pass; \
	fi; \
	echo "checker/selftest $$status" > $(RESULTS)/checker-selftest.result; \
	echo "checker/selftest: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

test-clean:
	@rm -rf $(RESULTS)

test: $(UNIT_RESULTS) top-cases checker-selftest
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) test-summary

# Known issues name top-level cases only, the first word of a line; a unit
# test never fails quietly.
test-summary:
	@passed=0; failed=0; blocking=0; \
	for file in $(RESULTS)/*.result; do \
	  [ -e "$$file" ] || continue; \
	  read -r name status < "$$file"; \
	  if [ "$$status" = pass ]; then passed=$$((passed + 1)); continue; fi; \
	  failed=$$((failed + 1)); \
	  case=$${name#top/}; \
	  if [ "$$case" != "$$name" ] && [ -f $(KNOWN_ISSUES) ] \
	     && grep -Eq "^$$case([[:space:]]|$$)" $(KNOWN_ISSUES); then \
	    echo "known issue: $$name failed"; \
	  else \
	    echo "FAILED: $$name"; blocking=$$((blocking + 1)); \
	  fi; \
	done; \
	if [ $$((passed + failed)) -eq 0 ]; then echo "no test ran"; blocking=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$blocking -eq 0 ]

# Mutants

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
