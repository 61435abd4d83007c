# Synthesis tool commands, included by the Makefile

GATESYN ?= gatesyn
SYNTH_THREADS ?= 8
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner, regular Vt; the first library sets the time unit (ps) and the
# RAM macros come last
SYNTH_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/fakeram_256x128.lib \
	$(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# Elaboration lint
#
# Only --rules chip with --no-latches refuses latches, combinational loops and
# undriven or multiply driven nets; without them the lint passes such nets.
# Checkers are left out, as synthesis never reads them.

.PHONY: $(addprefix elab-,$(BUILDS))
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@command -v $(GATESYN) > /dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	@if $(GATESYN) lint --top $(TOP) --rules chip --no-latches -f rtl/$(TOP)_$*.f \
	     > $(BUILD)/elab/$*.log 2>&1; then \
	  echo "elab: $*-port build clean (log $(BUILD)/elab/$*.log)"; \
	else \
	  grep -E '^(Error|ERROR|Warning)' $(BUILD)/elab/$*.log | head -n 40; \
	  echo "elab: $*-port build refused (log $(BUILD)/elab/$*.log)"; exit 1; \
	fi

# Full-size synthesis
#
# The 32-port build against the slow corner with the RAM macros mapped. The
# report keeps the cell and area table and the tool's own timing estimate
# (FLOW-040); a run without that line has no result and fails.

SYNTH_DIR := $(BUILD)/synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@command -v $(GATESYN) > /dev/null || { echo "synth: $(GATESYN) not found"; exit 1; }
	@for lib in $(SYNTH_LIBS); do [ -f $$lib ] || { echo "synth: $$lib missing"; exit 1; }; done
	$(GATESYN) --top $(TOP) --threads $(SYNTH_THREADS) --same-polarity -D TG_RAM_MACROS \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/$(TOP).sdc -f rtl/$(TOP)_32.f \
	  -o $(SYNTH_DIR)/$(TOP).v --stat $(SYNTH_DIR)/cells.txt > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(SYNTH_DIR)/synth.log > $(SYNTH_DIR)/timing.txt \
	  || { echo "synth: no timing estimate in $(SYNTH_DIR)/synth.log"; exit 1; }
	@cat $(SYNTH_DIR)/timing.txt $(SYNTH_DIR)/cells.txt > $(SYNTH_DIR)/report.txt
	@grep -E 'FLOW-040' $(SYNTH_DIR)/report.txt
	@echo "synth: report in $(SYNTH_DIR)/report.txt"

# Four-state runs
#
# A few top-level cases in the four-state simulator, each started from a
# random two-state state of the whole switch drawn from the case's seed.

FOUR_STATE_SIM := poppy sim {files} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module $(TOP)
FOUR_STATE_CASES ?= untag_pad bad_fcs_stomp reset_traffic cpu_path register_reset
FOUR_STATE_SEED ?= 3

.PHONY: four-state
four-state:
	@mkdir -p $(BUILD)/four-state
	@command -v poppy > /dev/null || { echo "four-state: poppy not found"; exit 1; }
	@failed=0; \
	for case in $(FOUR_STATE_CASES); do \
	  log=$(BUILD)/four-state/$$case.log; \
	  if TG_FOUR_STATE_SIM="$(FOUR_STATE_SIM)" $(PYTHON) -B dv/scripts/run_top.py $$case \
	       --four-state --seed $(FOUR_STATE_SEED) --build $(CURDIR)/$(BUILD)/four-state > $$log 2>&1 \
	     && grep -Eq "^$$case: [1-9][0-9]* passed, 0 failed$$" $$log; then \
	    echo "four-state/$$case: pass"; \
	  else \
	    echo "four-state/$$case: fail (log $$log)"; tail -n 5 $$log; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# One unit alone
#
# make synth-unit UNIT=tg_arbiter [SIZE=32] synthesizes one module of the
# SIZE-port build with its parameters at their defaults, against the same
# libraries and constraints, so a unit's paths can be timed in minutes.
# Its ports are budgeted as the switch's pins are, which is pessimistic for
# a port that is a register inside the switch.

UNIT ?= tg_switch
SIZE ?= 32
SYNTH_UNIT_DIR := $(BUILD)/synth-unit/$(UNIT)-$(SIZE)

.PHONY: synth-unit
synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	@command -v $(GATESYN) > /dev/null || { echo "synth-unit: $(GATESYN) not found"; exit 1; }
	@for lib in $(SYNTH_LIBS); do [ -f $$lib ] || { echo "synth-unit: $$lib missing"; exit 1; }; done
	$(GATESYN) --top $(UNIT) --threads $(SYNTH_THREADS) --same-polarity -D TG_RAM_MACROS \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/$(TOP).sdc -f rtl/$(TOP)_$(SIZE).f \
	  -o $(SYNTH_UNIT_DIR)/$(UNIT).v --stat $(SYNTH_UNIT_DIR)/cells.txt > $(SYNTH_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_UNIT_DIR)/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(SYNTH_UNIT_DIR)/synth.log > $(SYNTH_UNIT_DIR)/timing.txt \
	  || { echo "synth-unit: no timing estimate in $(SYNTH_UNIT_DIR)/synth.log"; exit 1; }
	@cat $(SYNTH_UNIT_DIR)/timing.txt $(SYNTH_UNIT_DIR)/cells.txt > $(SYNTH_UNIT_DIR)/report.txt
	@grep -E 'FLOW-04[0-6]' $(SYNTH_UNIT_DIR)/report.txt
	@echo "synth-unit: report in $(SYNTH_UNIT_DIR)/report.txt"
