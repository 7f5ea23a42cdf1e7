# simulator: Poppy, event driven, four states
SIM_VERSION := poppy --version

# cocotb attaches through its Icarus VPI library, which Poppy loads as is
SIM_VPI_LIB = $(shell $(VENV_PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)

# $(call sim_cocotb,TOP,FILE_LIST,SEED); a run stops at its thousandth
# error, because a checker that fails every cycle fills the disk with its log
SIM_ERROR_LIMIT ?= 1000
sim_cocotb = poppy sim --timescale 1ns/1ps -vpi $(SIM_VPI_LIB) --seed $(3) --top $(1) -f $(2) \
	--stop-after-errors $(SIM_ERROR_LIMIT)

# $(call sim_random_init,MODULE,SEED): every register and memory of MODULE
# starts from a value drawn from SEED instead of x
sim_random_init = --two-state=random:$(2) --two-state-module $(1)

# Poppy reports $error, $fatal and failed assertions with this prefix and
# still leaves cocotb to exit 0, so the log is scanned for it.
SIM_ERROR_PATTERN := ^(ERROR|FATAL):

# synthesis front end: latches, loops, undriven and multiply driven nets
SYN_VERSION := gatesyn --version

# $(call syn_elab,TOP,FILE_LIST)
syn_elab = gatesyn lint --top $(1) --rules chip --no-latches --clock clk --reset rst_n -f $(2)

# place and route, equivalence
PNR_VERSION := laypnr -version
EQ_VERSION := eqcheck --version

TOOL_VERSIONS := SIM_VERSION SYN_VERSION PNR_VERSION EQ_VERSION

# full-size synthesis (make synth)

# High effort took up to twice the time of the default on the full design,
# and a quarter off its total negative slack.
SYNTH_EFFORT ?= high

# $(call syn_full,TOP,FILE_LIST,SDC,OUT_DIR): Liberty files in SYNTH_LIBS,
# cell LEF in SYNTH_LEFS, barred cells in SYNTH_DONT_USE, defines in
# SYNTH_DEFINES, modules kept whole in SYNTH_KEEP
syn_full = gatesyn tools/synth.tcl -top $(1) -f $(2) -sdc $(3) -out $(4) -threads $(JOBS) \
	$(addprefix -define ,$(SYNTH_DEFINES)) $(addprefix -lib ,$(SYNTH_LIBS)) \
	$(addprefix -lef ,$(SYNTH_LEFS)) $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
	$(addprefix -keep ,$(SYNTH_KEEP)) $(addprefix -effort ,$(SYNTH_EFFORT))
