# Proofs on the 4-port build with 8 pages a port, included by the Makefile
#
# Each property is one task of a proof file, and the tasks run in parallel.
# The target prints one line per task (proved, bounded to depth N, reached or
# failed) and a closing count, and fails on any failure, error or time-out. A
# counterexample of a task listed in dv/known_issues.txt is reported but does
# not fail the target.

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 6
FORMAL_TIMEOUT ?= 900

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@$(PYTHON) -B dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --build $(CURDIR)/$(FORMAL_DIR)
