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

# layout: the flow's OpenROAD steps run on laypnr, which takes OpenROAD's
# command line and Tcl; its version is printed by PNR_VERSION
PNR_OPENROAD_EXE ?= $(shell command -v laypnr)

# gate-level simulation: the netlist carries no delays, so the cells' specify
# paths and timing checks are left out; no start option is given, because
# Poppy starts every register and memory at x
SIM_GLS_FLAGS := -nospecify
sim_gls = $(call sim_cocotb,$(1),$(2),$(3)) $(SIM_GLS_FLAGS)

# equivalence of a unit's netlist with its RTL (make eqcheck)

# $(call eq_synth,TOP,FILE_LIST,SDC,OUT_DIR,STAGES_DIR): syn_full, which also
# writes the inner stages that guide the proof; they leave the netlist as it is
eq_synth = $(call syn_full,$(1),$(2),$(3),$(4)) -stages $(5)

# $(call eq_reference,TOP,FILE_LIST,OUT_FILE): the RTL as golden, macros kept
# as boxes that are compared at their pins, findings in OUT_FILE.findings
eq_reference = gatesyn ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
	$(addprefix -D ,$(SYNTH_DEFINES)) -f $(2) -o $(3) --findings $(3).findings

# cells that layout adds without logic, taken out of a routed netlist
EQ_PHYSICAL_CELLS := FILLER* DECAP* TAPCELL*

# $(call eq_netlist,NETLIST,OUT_FILE[,CUTS,CELLS_DIR]): a copy that the
# checker reads, with the register bits of CUTS cut out and a check of each
# cut cell written to CELLS_DIR
eq_netlist = python3 tools/eqcheck_netlist.py $(addprefix --lib ,$(SYNTH_LIBS)) \
	$(foreach cell,$(EQ_PHYSICAL_CELLS),--physical '$(cell)') \
	$(if $(3),--cuts $(3) --cells $(4)) --output $(2) $(1)

# $(call eq_cut_reference,REFERENCE,OUT_FILE,PATTERNS,CUTS): the reference
# without the registers that match, which are listed in CUTS
eq_cut_reference = python3 tools/eqcheck_netlist.py --reference \
	$(foreach pattern,$(3),--cut '$(pattern)') --cuts $(4) --output $(2) $(1)

# $(call eq_cell,DIR): a cut cell against a plain register, both written by
# eq_netlist; the reset is held as in the check of the unit
eq_cell = gatesyn ref --top cut_cell $(addprefix --lib ,$(SYNTH_LIBS)) -o $(1)/in/ref.v \
	--findings $(1)/in/ref.v.findings $(1)/register.v \
	&& python3 tools/eqcheck_job.py --top cut_cell --reference $(1)/in/ref.v --netlist $(1)/in/netlist.v \
	--findings $(1)/in/ref.v.findings $(addprefix --lib ,$(SYNTH_LIBS)) --clock clock --reset reset=1 \
	--reset-cycles $(EQ_RESET_CYCLES) --budget $(EQ_BUDGET) --threads 1 --output $(1)/job.yaml \
	&& cd $(1) && eqcheck --config job.yaml

# The checker refuses inputs in the folder it runs in and paths through a
# symbolic link, so the inputs go to RUN_DIR/in and RUN_DIR is a real path.
EQ_BUDGET ?= 3600
# Synthesis takes the design to be reset at the start and may rest on the
# states that the reset reaches, so the check starts from the reset as well.
EQ_RESET := rst_n=0
EQ_RESET_CYCLES := 2
# $(call eq_job,TOP,RUN_DIR[,CUTS]): the state of a cut register bit is held
# at its reset value while the reset is
eq_job = python3 tools/eqcheck_job.py --top $(1) --reference $(2)/in/ref.v \
	--netlist $(2)/in/netlist.v --findings $(2)/in/ref.v.findings --hints $(2)/in/stages \
	$(addprefix --lib ,$(SYNTH_LIBS)) --clock clk $(addprefix --reset ,$(EQ_RESET)) \
	--reset-cycles $(EQ_RESET_CYCLES) $(if $(3),--cuts $(3)) --budget $(EQ_BUDGET) --threads $(JOBS) \
	--output $(2)/job.yaml

# $(call eq_run,RUN_DIR): exit 0 is a proof, 1 a difference, 2 no answer and
# 3 to 5 a refused input or a failed run
eq_run = cd $(1) && eqcheck --config job.yaml
eq_result = case $(1) in 0) echo proved;; 1) echo not equal;; 2) echo undecided;; *) echo refused;; esac
EQ_SUMMARY_PATTERN := diagnosis:|Verdict:
