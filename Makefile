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

# Every test build counts line, branch and covergroup coverage, so that one
# make test gives both the results and the data for make coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_DIR := $(BUILD)/coverage

# Compiler cache for the generated C++, kept inside the build folder
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
endif

KNOWN_ISSUES := dv/known_issues.txt
LINT_WAIVERS := rtl/lint_waivers.vlt
CHK_LIST := rtl/tg_chk.f

# Unit tests: dv/unit/<name>/ holds sim.f and tb_<name>.sv
UNIT_DIRS := $(wildcard dv/unit/*/)
UNIT_NAMES := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))

# Top-level case driver and its list of cases. Cases written for the 32-port
# build (a ports argument of 32) are listed last, so that while that build is
# still compiling the 8-port cases are not held up behind them.
TOP_DRIVER := dv/scripts/run_top.py
TOP_CASE_LIST := $(PYTHON) -B -c 'import os, re, sys; \
	sys.path.insert(0, "$(dir $(TOP_DRIVER))"); import run_top; \
	path = lambda case: os.path.join("dv", "tests", "cases", case + ".py"); \
	large = lambda case: os.path.exists(path(case)) and bool(re.search(r"def build\(seed, ports=32\)", open(path(case)).read())); \
	print(" ".join(sorted(run_top.CASES, key=large)))'

.PHONY: all lint test elab coverage mutants synth clean test-clean test-summary top-cases
all: lint test

include tools/tools.mk
include dv/formal/formal.mk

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
	rm -f $(BUILD)/unit/$*/coverage.dat; \
	if [ ! -f dv/unit/$*/sim.f ] || [ ! -f dv/unit/$*/tb_$*.sv ]; then \
	  echo "dv/unit/$*: sim.f or tb_$*.sv missing" > $$log; \
	elif $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 $(VERILATOR_BUILD_FLAGS) $(COVERAGE_FLAGS) \
	       --top-module tb_$* -f dv/unit/$*/sim.f -Mdir $(BUILD)/unit/$* -LDFLAGS -lz > $$log 2>&1 \
	     && $(BUILD)/unit/$*/Vtb_$* +seed=1 +verilator+coverage+file+$(BUILD)/unit/$*/coverage.dat >> $$log 2>&1 \
	     && grep -Eq '^$*: [1-9][0-9]* passed, 0 failed$$' $$log; then \
	  status=pass; \
	fi; \
	echo "unit/$* $$status" > $@; \
	echo "unit/$*: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

# Top-level cases
#
# The driver runs one case a call ("$(TOP_DRIVER) CASE --build DIR") and names
# its cases in run_top.CASES. Cases run side by side under -j. They share the
# driver's one build of each port count, which the first case of that size
# makes while the others wait for it. A case passes only if the driver exits 0
# and closes with "CASE: N passed, 0 failed", N above zero. A case named in
# $(KNOWN_ISSUES) still runs and is reported.

TOP_CASES := $(shell $(TOP_CASE_LIST) 2> /dev/null)
TOP_RESULTS := $(addprefix $(RESULTS)/top-,$(addsuffix .result,$(TOP_CASES)))
TOP_SIZES := 32 8

# The two builds start ahead of the unit tests, the 32-port one first as it
# takes longest. A failed build is reported here and counted by each of its
# cases, which try it again.
.PHONY: $(addprefix top-build-,$(TOP_SIZES))
$(addprefix top-build-,$(TOP_SIZES)): top-build-%:
	@mkdir -p $(BUILD)/top
	@if $(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); import run_top; \
	     sys.exit(run_top.build($*, "$(CURDIR)/$(BUILD)/dv", False, "$(CURDIR)") is None)' \
	     > $(BUILD)/top/build-$*.log 2>&1; then \
	  echo "top: $*-port testbench built"; \
	else \
	  echo "top: $*-port testbench did not build (log $(BUILD)/top/build-$*.log)"; \
	  tail -n 20 $(BUILD)/top/build-$*.log; \
	fi

.PHONY: $(TOP_RESULTS)
$(TOP_RESULTS): $(RESULTS)/top-%.result: | test-clean
	@mkdir -p $(BUILD)/top $(RESULTS)
	@log=$(BUILD)/top/$*.log; status=fail; \
	rm -f $(BUILD)/dv/runs/$*/coverage.dat; \
	if $(PYTHON) -B $(TOP_DRIVER) $* --build $(CURDIR)/$(BUILD)/dv > $$log 2>&1 \
	   && grep -Eq "^$*: [1-9][0-9]* passed, 0 failed$$" $$log; then \
	  status=pass; \
	fi; \
	echo "top/$* $$status" > $@; \
	echo "top/$*: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

# A driver that is missing or names no case is a failure of its own
top-cases: $(TOP_RESULTS) | test-clean
	@mkdir -p $(BUILD)/top $(RESULTS)
	@if [ ! -f $(TOP_DRIVER) ]; then \
	  echo "top/driver fail" > $(RESULTS)/top-driver.result; \
	  echo "top: $(TOP_DRIVER) missing, counted as a failure"; \
	elif [ -z "$(TOP_CASES)" ]; then \
	  $(TOP_CASE_LIST) > $(BUILD)/top/list.log 2>&1 || true; \
	  echo "top/list fail" > $(RESULTS)/top-list.result; \
	  echo "top: no case list from the driver (log $(BUILD)/top/list.log)"; \
	fi

# Self-test of the reference model and the checker, without the design

SELFTEST_RESULT := $(RESULTS)/model-selftest.result

.PHONY: $(SELFTEST_RESULT)
$(SELFTEST_RESULT): | test-clean
	@mkdir -p $(BUILD)/selftest $(RESULTS)
	@log=$(BUILD)/selftest/test.log; status=fail; \
	if $(PYTHON) -B dv/scripts/selftest_model.py > $$log 2>&1 \
	   && grep -Eq '^model-selftest: [1-9][0-9]* passed, 0 failed$$' $$log; then \
	  status=pass; \
	fi; \
	echo "selftest/model $$status" > $@; \
	echo "selftest/model: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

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

test: $(addprefix top-build-,$(TOP_SIZES)) $(UNIT_RESULTS) $(SELFTEST_RESULT) top-cases checker-selftest
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) test-summary

# Known issues name top-level cases only, the first word of a line; a unit
# test never fails quietly. A test that left no result is a failure.
test-summary:
	@mkdir -p $(RESULTS)
	@passed=0; failed=0; blocking=0; \
	for file in $(UNIT_RESULTS) $(TOP_RESULTS); do \
	  [ -e "$$file" ] || { name=$$(basename $$file .result); name=$${name/-//}; \
	    echo "$$name fail" > $$file; echo "$$name: no result"; }; \
	done; \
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

# Coverage
#
# Merges the data that the last make test left beside every unit test and
# top-level case, and builds nothing. Line and branch coverage of rtl/ must
# reach 90% each and every covergroup bin must be hit, unless the shortfall is
# named in $(KNOWN_ISSUES) (coverage-lines, coverage-branches or
# cover/<bin>). Exclusions and the case that should hit each bin are listed
# in dv/coverage/.

coverage:
	@cases=$$($(TOP_CASE_LIST)) || { echo "coverage: no case list from $(TOP_DRIVER)"; exit 1; }; \
	data="$(foreach name,$(UNIT_NAMES),$(BUILD)/unit/$(name)/coverage.dat)"; \
	for case in $$cases; do data="$$data $(BUILD)/dv/runs/$$case/coverage.dat"; done; \
	$(PYTHON) -B dv/scripts/coverage.py --out $(COVERAGE_DIR) $$data

# Mutants

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
