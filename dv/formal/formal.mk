# Proofs on the 4-port build with 8 pages a port, included by the Makefile
#
# Each property is one task of a proof file, and the tasks run in parallel.
# The target prints one line per task (proved, bounded to depth N, reached or
# failed) and a closing count, and fails on any failure, error or time-out.
# Each solver process is ended after FORMAL_CPU_LIMIT seconds of CPU time, and
# each task after FORMAL_TIMEOUT seconds of wall time, and the task then fails. A
# counterexample of a task listed in dv/known_issues.txt, or a listed reach task
# that is not reached, is reported but does not fail the target.
#
# The CPU limit bounds the solver's work. The wall limit only ends a task that
# hangs, so it is three CPU limits by default, because a niced task on a
# machine loaded three times over gets about a third of a core.

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))
FORMAL_CPU_LIMIT ?= 900
FORMAL_TIMEOUT ?= $(shell echo $$(( 3 * $(FORMAL_CPU_LIMIT) )))

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@$(PYTHON) -B dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --cpu-limit $(FORMAL_CPU_LIMIT) \
	  --build $(CURDIR)/$(FORMAL_DIR)
