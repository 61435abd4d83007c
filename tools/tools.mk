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
# The 32-port build against the slow corner with the RAM macros mapped, run by
# tools/synth.tcl. The report keeps the tool's own timing estimate (FLOW-040)
# and the cell table, and units.txt the worst slack of the paths that end in
# each top-level unit, by the tool's timing of the netlist. A run without the
# estimate, or with a unit that has no figure, has no result and fails.
# SYNTH_SIZE=8 or 4 runs a smaller build into build/synth-<size>.

SYNTH_SIZE ?= 32
SYNTH_DIR := $(BUILD)/synth$(if $(filter 32,$(SYNTH_SIZE)),,-$(SYNTH_SIZE))
SYNTH_PORTS := $(shell seq 0 $$(($(SYNTH_SIZE) - 1)))
SYNTH_UNITS := u_ctrl u_time_base $(foreach port,$(SYNTH_PORTS),g_rx[$(port)]) u_lookup \
	$(foreach port,$(SYNTH_PORTS) $(SYNTH_SIZE),g_ibm[$(port)]) u_arbiter u_xbar \
	$(foreach port,$(SYNTH_PORTS),g_egress[$(port)]) u_cpu_port

synth:
	@mkdir -p $(SYNTH_DIR)
	@command -v $(GATESYN) > /dev/null || { echo "synth: $(GATESYN) not found"; exit 1; }
	@for lib in $(SYNTH_LIBS); do [ -f $$lib ] || { echo "synth: $$lib missing"; exit 1; }; done
	@rm -f $(SYNTH_DIR)/units.txt $(SYNTH_DIR)/report.txt
	$(GATESYN) tools/synth.tcl -top $(TOP) -list rtl/$(TOP)_$(SYNTH_SIZE).f -sdc syn/$(TOP).sdc \
	  -out $(SYNTH_DIR) -threads $(SYNTH_THREADS) -define TG_RAM_MACROS $(addprefix -lib ,$(SYNTH_LIBS)) \
	  $(foreach unit,$(SYNTH_UNITS),-unit '$(unit)') > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(SYNTH_DIR)/synth.log > $(SYNTH_DIR)/timing.txt \
	  || { echo "synth: no timing estimate in $(SYNTH_DIR)/synth.log"; exit 1; }
	@[ -s $(SYNTH_DIR)/units.txt ] || { echo "synth: no unit slacks in $(SYNTH_DIR)/units.txt"; exit 1; }
	@cat $(SYNTH_DIR)/timing.txt $(SYNTH_DIR)/units.txt $(SYNTH_DIR)/cells.txt > $(SYNTH_DIR)/report.txt
	@grep -E 'FLOW-040' $(SYNTH_DIR)/report.txt
	@cat $(SYNTH_DIR)/units.txt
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
SYNTH_UNIT_FLAGS ?=

.PHONY: synth-unit
synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	@command -v $(GATESYN) > /dev/null || { echo "synth-unit: $(GATESYN) not found"; exit 1; }
	@for lib in $(SYNTH_LIBS); do [ -f $$lib ] || { echo "synth-unit: $$lib missing"; exit 1; }; done
	$(GATESYN) --top $(UNIT) --threads $(SYNTH_THREADS) --same-polarity -D TG_RAM_MACROS $(SYNTH_UNIT_FLAGS) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/$(TOP).sdc -f rtl/$(TOP)_$(SIZE).f \
	  -o $(SYNTH_UNIT_DIR)/$(UNIT).v --stat $(SYNTH_UNIT_DIR)/cells.txt > $(SYNTH_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_UNIT_DIR)/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(SYNTH_UNIT_DIR)/synth.log > $(SYNTH_UNIT_DIR)/timing.txt \
	  || { echo "synth-unit: no timing estimate in $(SYNTH_UNIT_DIR)/synth.log"; exit 1; }
	@cat $(SYNTH_UNIT_DIR)/timing.txt $(SYNTH_UNIT_DIR)/cells.txt > $(SYNTH_UNIT_DIR)/report.txt
	@grep -E 'FLOW-04[0-6]' $(SYNTH_UNIT_DIR)/report.txt
	@echo "synth-unit: report in $(SYNTH_UNIT_DIR)/report.txt"

# Place and route of one unit
#
# make pnr UNIT=<module> [SIZE=32] synthesizes the unit as synth-unit does,
# with the inner stages kept for the equivalence check, then runs the stock
# OpenROAD flow on that netlist with the router in place of openroad, under
# syn/config.mk and syn/tg_switch.sdc. syn/check_pnr.py passes the layout
# only with every net routed, no router DRC violation and no negative setup
# or hold slack at either corner. The routed netlist is then proved equal to
# the RTL. Both must pass; the summary is build/pnr/<module>-<size>/report.txt.

LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 2
PNR_EQ_BUDGET_S ?= 3600
PNR_DIR := $(BUILD)/pnr/$(UNIT)-$(SIZE)
PNR_FLOW := $(CURDIR)/$(PNR_DIR)/flow
PNR_RESULTS := $(PNR_FLOW)/results/asap7/$(UNIT)/base
PNR_REPORTS := $(PNR_FLOW)/reports/asap7/$(UNIT)/base
PNR_LOGS := $(PNR_FLOW)/logs/asap7/$(UNIT)/base
PNR_EQ := $(PNR_DIR)/eq

# Without UNIT, make pnr takes every unit of PNR_UNITS (module:size),
# PNR_JOBS at a time, each with its log in build/pnr/<module>-<size>.log,
# then the gate-level runs, and fails if any of them failed
PNR_UNITS ?= tg_rx_mac:32 tg_time_base:32 tg_cpu_port:32 tg_parser:32 tg_fwd_decide:32 \
	tg_lookup_copy:32 tg_learn_queue:32 tg_pulse_merge:32 tg_egress:32 tg_update_engine:32 \
	tg_ctrl:8 tg_ibm:8 tg_arbiter:8 tg_xbar:8
PNR_JOBS ?= 1

.PHONY: pnr pnr-unit pnr-flow pnr-eq
ifeq ($(origin UNIT),command line)
pnr: pnr-unit
else
pnr:
	@mkdir -p $(BUILD)/pnr
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} sh -c \
	  'entry={}; log=$(BUILD)/pnr/$${entry%%:*}-$${entry##*:}.log; \
	   $(MAKE) --no-print-directory pnr-unit UNIT=$${entry%%:*} SIZE=$${entry##*:} > $$log 2>&1; \
	   tail -n 1 $$log' || true
	@failed=0; \
	for entry in $(PNR_UNITS); do \
	  name=$${entry%%:*}-$${entry##*:}; \
	  grep -q "^pnr $$name: pass$$" $(BUILD)/pnr/$$name.log 2> /dev/null || failed=$$((failed + 1)); \
	done; \
	$(MAKE) gate-level || failed=$$((failed + 1)); \
	echo "pnr: $$failed failed"; \
	[ $$failed -eq 0 ]
endif

pnr-unit:
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "pnr: $(EQCHECK) not found"; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "pnr: no flow in FLOW_HOME ($(FLOW_HOME))"; exit 1; }
	@rm -rf $(PNR_DIR) $(SYNTH_UNIT_DIR)
	@mkdir -p $(PNR_DIR)
	@$(MAKE) synth-unit UNIT=$(UNIT) SIZE=$(SIZE) SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_UNIT_FLAGS="--stages $(SYNTH_UNIT_DIR)/stages"
	@status=0; \
	$(MAKE) pnr-flow || status=1; \
	$(MAKE) pnr-eq || status=1; \
	{ echo "synthesized cells $$(awk '/ cells$$/ { print $$1; exit }' $(SYNTH_UNIT_DIR)/cells.txt)"; \
	  cat $(PNR_DIR)/check.txt $(PNR_EQ)/verdict.txt; } > $(PNR_DIR)/report.txt 2> /dev/null || status=1; \
	echo "pnr: summary in $(PNR_DIR)/report.txt"; \
	[ $$status -eq 0 ] && echo "pnr $(UNIT)-$(SIZE): pass" || { echo "pnr $(UNIT)-$(SIZE): fail"; exit 1; }

# The flow is a make of its own, so none of this make's variables reach it
pnr-flow:
	@echo "pnr: layout of $(UNIT) ($(SIZE)-port build), log $(PNR_DIR)/flow.log"
	@flow=0; \
	cd $(PNR_DIR) && env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_UNIT_DIR)/$(UNIT).v \
	  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  > $(CURDIR)/$(PNR_DIR)/flow.log 2>&1 || flow=1; \
	cd $(CURDIR); \
	status=0; \
	$(PYTHON) -B syn/check_pnr.py --unit $(UNIT) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  > $(PNR_DIR)/check.txt || status=1; \
	if [ $$flow -ne 0 ]; then \
	  { grep -E '^\[ERROR|^Error' $(PNR_DIR)/flow.log || true; } | head -n 3 \
	    | sed 's/^/flow stopped: /' >> $(PNR_DIR)/check.txt; \
	  status=1; \
	fi; \
	cat $(PNR_DIR)/check.txt; exit $$status

# The checker refuses inputs in its working folder, so they go one below.
# The clears of each top-level unit come from its own reset stage, a register, and with
# registers free the control rule wants each register that drives a clear
# paired with one of the reference's, so the rule is off. Glitches on clock
# and clear nets are then not looked for.
# An x in the RTL (an index past the end, an x default) may take any value
# in the netlist; the job says so only where the reference names one.
PNR_EQ_FLAGS = $(addprefix --lib ,$(SYNTH_LIBS)) -D TG_RAM_MACROS -f rtl/$(TOP)_$(SIZE).f

pnr-eq:
	@rm -rf $(PNR_EQ)
	@mkdir -p $(PNR_EQ)/in
	@echo "fail: no equivalence run" > $(PNR_EQ)/verdict.txt
	@[ -f $(PNR_RESULTS)/6_final.v ] || { echo "equivalence: no routed netlist" | tee $(PNR_EQ)/verdict.txt; exit 1; }
	@$(GATESYN) ref --top $(UNIT) $(PNR_EQ_FLAGS) -o $(PNR_EQ)/in/ref.v \
	  --findings $(PNR_EQ)/in/findings.txt > $(PNR_EQ)/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_EQ)/ref.log; echo "equivalence: no reference" | tee $(PNR_EQ)/verdict.txt; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/net.v
	@cp -r $(SYNTH_UNIT_DIR)/stages $(PNR_EQ)/in/stages
	@golden_x=free; \
	if grep -Eq '^(x|undriven|full_case|parallel_case) ' $(PNR_EQ)/in/findings.txt; then golden_x=dont_care; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  printf "liberty_files: ["; printf "'%s', " $(SYNTH_LIBS) | sed 's/, $$//'; echo "]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: off"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "log_file: 'eq.log'"; \
	} > $(PNR_EQ)/job.yaml
	@echo "pnr: equivalence of the routed $(UNIT) with its RTL, log $(PNR_EQ)/run.log"
	@status=0; \
	cd $(PNR_EQ) && $(EQCHECK) --config job.yaml > run.log 2>&1 || status=$$?; \
	verdict=$$({ grep -o 'Verdict: .*' run.log || true; } | tail -n 1 | cut -c1-160); \
	if [ $$status -eq 0 ]; then result=pass; else result=fail; fi; \
	echo "equivalence $(UNIT): $$result (exit $$status) $${verdict:-no verdict}" | tee verdict.txt; \
	[ $$status -eq 0 ]

# Gate-level runs
#
# The 4-port build is synthesized as synth-unit does (make synth-unit
# UNIT=tg_switch SIZE=4), then run with the PDK's cell models and the RAM
# models of dv/gate/. gate-reset starts every flop and RAM word at X and
# fails unless each control output is known from a few cycles into reset on.
# gate-test runs each top-level case of GATE_CASES on the netlist, also from
# X, and fails if any of them fails. In the cell models the reset clears a
# flop at time 0, so the testbench's log sees no X there, where the RTL's
# edge-triggered clears would leave one.

GATE_SIZE := 4
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth-unit/tg_switch-$(GATE_SIZE)/tg_switch.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_FILES = +define+TG_NUM_PORTS=$(GATE_SIZE) +define+TG_PAGES_PER_PORT=8 rtl/tg_pkg.sv \
	$(GATE_NETLIST) dv/gate/fakeram_256x128.sv dv/gate/fakeregfile_128x64.sv \
	$(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM := poppy sim -nospecify
GATE_CASES ?= gate_unicast gate_multicast_ptp
GATE_SEED ?= 1

.PHONY: gate-level gate-netlist gate-reset gate-test
gate-level: gate-reset gate-test

# A netlist older than any RTL source or the constraints is made again
gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(shell find rtl \( -path rtl/chk -o -name tg_chk.f \) -prune -o \( -name '*.sv' -o -name '*.f' \) -print) syn/$(TOP).sdc
	@$(MAKE) synth-unit UNIT=tg_switch SIZE=$(GATE_SIZE)

gate-reset: gate-netlist
	@mkdir -p $(GATE_DIR)
	@command -v poppy > /dev/null || { echo "gate-reset: poppy not found"; exit 1; }
	@log=$(GATE_DIR)/reset.log; \
	if $(GATE_SIM) $(GATE_FILES) dv/gate/tg_gate_reset_tb.sv --top tg_gate_reset_tb > $$log 2>&1 \
	   && grep -Eq '^gate-reset: 1 passed, 0 failed$$' $$log; then \
	  echo "gate-reset: pass (log $$log)"; \
	else \
	  tail -n 15 $$log; echo "gate-reset: fail (log $$log)"; exit 1; \
	fi

gate-test: gate-netlist
	@mkdir -p $(GATE_DIR)
	@command -v poppy > /dev/null || { echo "gate-test: poppy not found"; exit 1; }
	@failed=0; \
	for case in $(GATE_CASES); do \
	  log=$(GATE_DIR)/$$case.log; \
	  if TG_GATE_SIM="$(GATE_SIM) {files} --top {top} --seed {seed}" \
	       $(PYTHON) -B dv/scripts/run_gate.py $$case --seed $(GATE_SEED) --files "$(GATE_FILES)" \
	       --build $(CURDIR)/$(GATE_DIR) > $$log 2>&1 \
	     && grep -Eq "^$$case: [1-9][0-9]* passed, 0 failed$$" $$log; then \
	    echo "gate-test/$$case: pass (log $$log)"; \
	  else \
	    tail -n 15 $$log; echo "gate-test/$$case: fail (log $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
