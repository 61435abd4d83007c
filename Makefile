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

# Compiler cache for the generated C++, kept inside the build folder. The
# simulator's makefile includes a precompiled header in every file, which the
# cache takes only with these sloppiness settings.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

KNOWN_ISSUES := dv/known_issues.txt
LINT_WAIVERS := rtl/lint_waivers.vlt
CHK_LIST := rtl/tg_chk.f

# Unit tests: dv/unit/<name>/ holds sim.f and tb_<name>.sv
UNIT_DIRS := $(wildcard dv/unit/*/)
UNIT_NAMES := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))

# Top-level case driver and its list of cases, in the order make starts them:
# the 32-port cases first, then by the times recorded in dv/tests/case_times.tsv,
# longest first. Each case is listed with the port count of its build.
TOP_DRIVER := dv/scripts/run_top.py
TOP_CASE_LIST := $(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); \
	import run_top; print(" ".join(run_top.ordered()))'
TOP_CASE_SIZES := $(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); \
	import run_top; times = run_top.case_times(); \
	print(" ".join(f"{case}:{run_top.build_size(case, times)}" for case in run_top.ordered()))'
TOP_LONG_LIST := $(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); \
	import run_top; print(" ".join(run_top.long_cases()))'

.PHONY: all lint test elab coverage mutants synth clean test-clean test-summary top-cases \
	test-long case-times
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

TOP_ENTRIES := $(shell $(TOP_CASE_SIZES) 2> /dev/null)
TOP_CASES := $(foreach entry,$(TOP_ENTRIES),$(firstword $(subst :, ,$(entry))))
TOP_RESULTS := $(addprefix $(RESULTS)/top-,$(addsuffix .result,$(TOP_CASES)))
TOP_SIZES := 32 8 4

# The builds start ahead of everything else, the 32-port one first as it takes
# longest. Each case waits for its own build without holding a job, so a job
# that comes free takes the first case of the list whose build is done. A
# failed build is reported here and counted by each of its cases, which try it
# again.
.PHONY: $(addprefix top-build-,$(TOP_SIZES))
$(addprefix top-build-,$(TOP_SIZES)): top-build-%:
	@mkdir -p $(BUILD)/top
	@rm -f $(BUILD)/top/build-$*.done
	@if $(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); import run_top; \
	     sys.exit(run_top.build($*, "$(CURDIR)/$(BUILD)/dv", False, "$(CURDIR)") is None)' \
	     > $(BUILD)/top/build-$*.log 2>&1; then \
	  echo "top: $*-port testbench built"; \
	else \
	  echo "top: $*-port testbench did not build (log $(BUILD)/top/build-$*.log)"; \
	  tail -n 20 $(BUILD)/top/build-$*.log; \
	fi; \
	touch $(BUILD)/top/build-$*.done

$(foreach entry,$(TOP_ENTRIES),$(eval \
  $(RESULTS)/top-$(firstword $(subst :, ,$(entry))).result: | top-build-$(lastword $(subst :, ,$(entry)))))
TOP_BUILDS := $(addprefix top-build-,$(filter $(foreach entry,$(TOP_ENTRIES),$(lastword $(subst :, ,$(entry)))),$(TOP_SIZES)))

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

# The unit tests come after the top-level cases, so they take the jobs left
# free while the top-level builds compile
test: $(TOP_BUILDS) top-cases $(UNIT_RESULTS) $(SELFTEST_RESULT) checker-selftest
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
	  case=$${name#top/}; case=$${case#long/}; \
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

# Long forms
#
# A case may have a long form (more frames, or the 32-port build) that runs
# outside CI and before a release. make test-long runs every long form side by
# side under -j, with the same rules as make test, into its own results folder,
# and ends with its own summary line. A long form gets LONG_TIMEOUT CPU seconds of
# simulation.

LONG_RESULTS := $(BUILD)/results-long
LONG_TIMEOUT ?= 7200
LONG_CASES := $(shell $(TOP_LONG_LIST) 2> /dev/null)

test-long:
	@rm -rf $(LONG_RESULTS)
	@mkdir -p $(BUILD)/top $(LONG_RESULTS)
	@[ -n "$(LONG_CASES)" ] || { echo "test-long: no case has a long form"; exit 1; }
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) $(addprefix $(LONG_RESULTS)/top-,$(addsuffix .result,$(LONG_CASES)))
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) test-summary RESULTS=$(LONG_RESULTS) UNIT_RESULTS= \
	  TOP_RESULTS="$(addprefix $(LONG_RESULTS)/top-,$(addsuffix .result,$(LONG_CASES)))"

$(LONG_RESULTS)/top-%.result:
	@log=$(BUILD)/top/$*-long.log; status=fail; \
	rm -f $(BUILD)/dv/runs/$*_long/coverage.dat; \
	if $(PYTHON) -B $(TOP_DRIVER) $* --long --cpu-limit $(LONG_TIMEOUT) --build $(CURDIR)/$(BUILD)/dv > $$log 2>&1 \
	   && grep -Eq "^$*: [1-9][0-9]* passed, 0 failed$$" $$log; then \
	  status=pass; \
	fi; \
	echo "long/$* $$status" > $@; \
	echo "long/$*: $$status (log $$log)"; \
	if [ $$status = fail ]; then tail -n 20 $$log; fi

# Measured times
#
# Writes the CPU seconds of each case's last run (case generation, simulation
# and checker, from the times.txt in its run folder) into
# dv/tests/case_times.tsv, which sets the order of the cases. A case with no
# times.txt keeps its row.

case-times:
	@$(PYTHON) -B -c 'import sys; sys.path.insert(0, "$(dir $(TOP_DRIVER))"); import run_top; \
	  run_top.write_case_times("$(CURDIR)/$(BUILD)/dv/runs")'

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
