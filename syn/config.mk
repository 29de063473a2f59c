export PLATFORM = asap7
export DESIGN_NAME ?= pls_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SOURCES
# PLS_RTL names the source folder and PLS_FILES its file list, so a unit can be
# synthesized alone from the same config.
export PLS_RTL ?= $(PLS_ROOT)/rtl
export PLS_FILES ?= $(PLS_RTL)/pls.f
export VERILOG_FILES = $(addprefix $(PLS_RTL)/,$(shell cat $(PLS_FILES)))
# PLS_DEFINES carries the defines of a unit that is built only with them
export VERILOG_DEFINES = -D PLS_RAM_MACROS $(PLS_DEFINES)
export SDC_FILE = $(PLS_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Interface ports without a type parameter stay as ports of a unit synthesized
# alone, and slang flattens each into one port per modport signal. Channels take
# their flit type from a parameter, so the shells in syn/ flatten those.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM MACROS
export ADDITIONAL_LEFS = $(foreach m,$(PLS_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PLS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
PLS_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# make pnr sizes a square die after synthesis (syn/pnr_die.py) and passes it in
# PLS_DIE_AREA and PLS_CORE_AREA. The flattened channels give the cluster shim
# and the intake so many port bits that their pins, not their cells, set the die.
ifneq ($(PLS_DIE_AREA),)
export DIE_AREA = $(PLS_DIE_AREA)
export CORE_AREA = $(PLS_CORE_AREA)
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55

# The intake's die is set by its 19,684 port bits, and its cells fill about
# 1% of the core. Routability-driven placement inflated them against the
# congestion of the pin nets at the die's edges, which moving cells does not
# relieve, and it diverged or stalled there, so the intake places without it.
ifeq ($(DESIGN_NAME),pls_intake_syn)
export GPL_ROUTABILITY_DRIVEN = 0
endif

# Pins go on every second M4 and M5 track, so the router can jog beside each
# one. make pnr passes the spacing that syn/pnr_die.py picks.
PLS_PIN_TRACKS ?= 2
export PLACE_PINS_ARGS = -min_distance $(PLS_PIN_TRACKS) -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired with 20 ps to spare, because detailed routing's parasitics
# took the far-atomics engine at 16 trackers from positive hold slack after
# global routing to -4.3 ps at the fast corner.
export HOLD_SLACK_MARGIN = 20

# ROUTING
# Detailed routing stops after 16 of its 64 iterations. On the cluster shim the
# last two violations took from the 4th to the 19th iteration, at 4 minutes per
# five iterations. Violations left are counted by make pnr_report.
export DETAILED_ROUTE_END_ITERATION = 16
