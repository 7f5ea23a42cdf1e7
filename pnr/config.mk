# set by make pnr: UNIT, MODULE when a module of the unit is laid out alone,
# SYNTH_DIR (the netlist) and WORK_HOME (with lef/)
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(or $(MODULE),cvy_$(UNIT))
export DESIGN_NICKNAME = $(or $(MODULE),$(UNIT))

export SYNTH_NETLIST_FILES = $(SYNTH_DIR)/netlist.v
export SDC_FILE = $(PNR_DIR)/cvy_pnr.sdc

# RAM macros that synthesis placed in the unit
MACROS := $(sort $(shell grep -ohE '\b(fakeram7|fakeregfile)_[0-9x]+\b' $(SYNTH_NETLIST_FILES)))
MACRO_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,$(addsuffix .lib,$(MACROS)))
export ADDITIONAL_LIBS = $(MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake(ram7|regfile)_.*

# views with the M4 edge cleared, written by pnr/macro_lef.py
export ADDITIONAL_LEFS = $(addprefix $(WORK_HOME)/lef/,$(addsuffix .lef,$(MACROS)))

# slow and fast corners; the macros have one Liberty view for both
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The read mux has 887 ports on 56 um2 of cells, and a core of 40 % leaves
# 63 um of die edge where its pins need 85 um. The wider margin gives the
# pins that edge and keeps the core at the units' utilization.
ifeq ($(MODULE),cvy_buf_rdmux)
export CORE_MARGIN = 6
endif

# Hold is repaired with 10 ps to spare, because routing after the repair
# left the release unit 0.1 ps short at the fast corner with no margin.
export HOLD_SLACK_MARGIN = 10

# worst slack per corner, for pnr/check_pnr.py
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_slack.tcl
