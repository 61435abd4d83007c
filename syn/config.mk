# Layout of one unit of the switch on ASAP7, for every unit and size alike.
# The caller gives DESIGN_NAME, SYNTH_NETLIST_FILES (the synthesized unit)
# and WORK_HOME.

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)tg_switch.sdc

# Slow corner for repair and reports, fast corner checked alongside
export CORNER = WC
export CORNERS = WC BC

# RAMs, mapped by the RAM wrapper; they have one Liberty view each
export ADDITIONAL_LEFS = \
	$(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = \
	$(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# The macros' pins lie along one edge at a fine pitch, so each macro keeps
# 10 um clear for their escape
export MACRO_PLACE_HALO = 10 10

# Vias may land inside M4 pins, which the macros' pins are. With the macros
# where the macro placer put them this halved the router's faults at the
# register-file pins; with the hand placement below it made no difference on
# the CPU port.
export VIA_IN_PIN_MIN_LAYER = M4
export VIA_IN_PIN_MAX_LAYER = M5

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Per-corner slack and routed-net reports for the sign-off check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl

# Units whose pins, not their cells, set the die take every track for pins.
# The time base fans the time out to every port, about 7,000 pins at 32
# ports, and also needs a larger die. The crossbar has about 3,400 at 8.
ifneq ($(filter $(DESIGN_NAME),tg_time_base tg_xbar),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),tg_time_base)
export CORE_UTILIZATION = 15
endif

# The lookup copy's RAM address pins follow its input ports through a few
# gates, and two of them came out a few ps short of hold at the fast corner
# once the routed wires were extracted, after the last hold repair at global
# routing. A hold margin for that repair covers the difference.
ifeq ($(DESIGN_NAME),tg_lookup_copy)
export HOLD_SLACK_MARGIN = 20
endif

# The learn queue needs more hold buffers than the repair gives by default
ifeq ($(DESIGN_NAME),tg_learn_queue)
export POST_CTS_TCL = $(SYN_DIR)hold_repair.tcl
endif

# Units whose RAMs are all register files place them by hand, in columns with
# the pins facing in, which needs a larger die. The control unit's counter RAM
# is three register files too, and where the macro placer put them the router
# left 435 faults on M4 at their pin edges.
ifneq ($(filter $(DESIGN_NAME),tg_egress tg_cpu_port tg_ctrl),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl
export CORE_UTILIZATION = 30
endif
