SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.SUFFIXES:

RTL_UNITS := ing buf lkp sta mac rel egr csr
ALL_UNITS := $(RTL_UNITS)
# units whose mutation rows run, every unit in ci
MUTANT_UNITS ?= $(RTL_UNITS)

# units that must have a testbench of their own, besides every folder of
# dv/unit; the egress unit is tested whole by the egr_eth testbench
UNIT_TESTBENCHES := $(filter-out egr,$(ALL_UNITS))
TEST_UNITS := $(sort $(UNIT_TESTBENCHES) $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/)))))
TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/top/test_*.py))))

SEED ?= 1
JOBS ?= $(shell nproc)
RUN_TIMEOUT ?= 1800
BUILD := build

VENV := .venv
VENV_PYTHON := $(VENV)/bin/python
VENV_PACKAGES := cocotb==2.1.0 cocotbext-axi==0.1.28 cocotbext-apb==1.1.0 \
	scapy==2.8.0 cryptography==51.0.1 pytest==9.2.0

include tools/tools.mk

# evaluated once, on first use, so that make venv works from an empty tree
cocotb_config = $(shell $(VENV_PYTHON) -m cocotb_tools.config $(1))
LIBPYTHON = $(eval LIBPYTHON := $(call cocotb_config,--libpython))$(LIBPYTHON)
PYGPI_ENTRY = $(eval PYGPI_ENTRY := $(call cocotb_config,--pygpi-entry-point))$(PYGPI_ENTRY)
PYGPI_PYTHON = $(eval PYGPI_PYTHON := $(call cocotb_config,--python-bin))$(PYGPI_PYTHON)
COCOTB_LIB_DIR = $(eval COCOTB_LIB_DIR := $(call cocotb_config,--lib-dir))$(COCOTB_LIB_DIR)
COCOTB_SHARE = $(eval COCOTB_SHARE := $(call cocotb_config,--share))$(COCOTB_SHARE)

RESULTS = $(VENV_PYTHON) scripts/results.py --known dv/known_failures.txt
VERILATOR_LINT := verilator --lint-only --quiet -Wall dv/lint/verilator.vlt
SLANG_LINT := slang -q --error-limit 0 -Wextra -Werror -f dv/lint/slang.f

# $(call require,FILES[,LOG]): stop with a list of every missing file
require = missing=0; for file in $(1); do \
	  if [ ! -e "$$file" ]; then echo "missing file: $$file" | tee -a $(or $(2),/dev/null) >&2; missing=1; fi; \
	done; [ $$missing = 0 ]

# $(call cocotb_env,TOP,MODULES,RUN_DIR,PYTHONPATH)
cocotb_env = COCOTB_TOPLEVEL=$(1) COCOTB_TEST_MODULES=$(2) \
	COCOTB_RESULTS_FILE=$(CURDIR)/$(3)/results.xml COCOTB_RANDOM_SEED=$(SEED) \
	PYGPI_PYTHON_BIN=$(PYGPI_PYTHON) GPI_USERS='$(LIBPYTHON);$(PYGPI_ENTRY)' \
	PYTHONPATH=$(4) PYTHONPYCACHEPREFIX=$(CURDIR)/$(BUILD)/pycache

# $(call run_logged,RUN_DIR,COMMAND): the status goes to sim.rc, never to make
run_logged = status=0; timeout $(RUN_TIMEOUT) $(2) > $(1)/sim.log 2>&1 || status=$$?; \
	echo $$status > $(1)/sim.rc

.PHONY: help
help:
	@echo "make unit UNIT=<unit>            unit testbench on the simulator"
	@echo "make unit-verilator UNIT=<unit>  unit testbench on Verilator"
	@echo "make top                         top-level tests"
	@echo "make top-verilator               top-level tests on Verilator"
	@echo "make coverage                    line and branch coverage on Verilator"
	@echo "make test                        every unit and top-level test"
	@echo "make lint                        Verilator and slang on every file list"
	@echo "make elab                        synthesis front end on the whole design"
	@echo "make gls [GLS_NETLIST=<file>]    gate-level simulation of the netlist of make synth"
	@echo "         [GLS_UNIT=<unit>]       (that unit's netlist among the RTL of the others)"
	@echo "make ci                          lint, elab, test and mutants"
	@echo "make mutants                     mutation runs of units $(MUTANT_UNITS)"
	@echo "make mutant-proofs               equivalence proofs of the waived mutation rows"
	@echo "make equiv [UNIT=<unit> [MODULE=<module>]]  equivalence of each unit's netlist with its RTL"
	@echo "                                 (EQ_NETLIST=<file>: that netlist of UNIT instead)"
	@echo "make model                       protocol models"
	@echo "make venv                        Python environment in $(VENV)"
	@echo "make versions                    versions of every tool"
	@echo "make pnr [UNIT=<unit> [MODULE=<module>]]    place and route of each unit, or of one module, outside ci"

# tool check, before anything runs

OPEN_TOOL_VERSIONS := 'verilator --version' 'verilator_coverage --version' 'slang --version'

.PHONY: versions
versions:
	@status=0; for command in $(foreach name,$(TOOL_VERSIONS),'$($(name))') $(OPEN_TOOL_VERSIONS); do \
	  if command -v $${command%% *} > /dev/null; then $$command 2>&1 | head -n 1; \
	  else echo "missing tool: $${command%% *}" >&2; status=1; fi; \
	done; [ $$status = 0 ]

# python environment

.PHONY: venv
venv:
	@if [ ! -x $(VENV_PYTHON) ]; then python3 -m venv $(VENV); fi
	@$(VENV_PYTHON) -m pip install --quiet --disable-pip-version-check $(VENV_PACKAGES)

# unit testbenches

# an RTL unit, a part of one (with its own sources.f or harness), or plain pytest
unit_kind = $(if $(filter $(1),$(ALL_UNITS)),rtl,$(if $(wildcard dv/unit/$(1)/sources.f dv/unit/$(1)/tb_$(1).sv),part,pytest))
unit_inputs = rtl/lib/lib.f $(wildcard rtl/lib/lib_chk.f) \
	$(if $(filter rtl,$(call unit_kind,$(1))),rtl/$(1)/$(1).f rtl/$(1)/$(1)_chk.f) \
	$(wildcard dv/unit/$(1)/sources.f dv/unit/$(1)/tb_$(1).sv)
unit_top = $(if $(wildcard dv/unit/$(1)/tb_$(1).sv),tb_$(1),cvy_$(1))
# test_<unit> first, then any other test module of the folder
comma := ,
empty :=
space := $(empty) $(empty)
unit_modules = $(subst $(space),$(comma),$(strip test_$(1) $(filter-out test_$(1),$(basename $(notdir $(wildcard dv/unit/$(1)/test_*.py))))))

# $(call file_list,INPUTS,RUN_DIR): one flat list, every file once
file_list = python3 scripts/filelist.py $(2)/files.f +incdir+rtl/include $(1)

# $(call random_init,MODULE): start state of MODULE drawn from SEED when RANDOM_INIT=1
random_init = $(if $(filter 1,$(RANDOM_INIT)),$(call sim_random_init,$(1),$(SEED)))

.PHONY: unit unit-verilator
unit unit-verilator:
	$(if $(UNIT),,$(error set UNIT, for example make $@ UNIT=sta))
	@$(MAKE) --no-print-directory run-$@-$(UNIT)
	@$(RESULTS) --error-pattern '$(if $(filter unit,$@),$(SIM_ERROR_PATTERN),$(VERILATOR_ERROR_PATTERN))' \
	  $(BUILD)/$@/$(UNIT)

run-unit-%: run = $(BUILD)/unit/$*
run-unit-%: kind = $(call unit_kind,$*)
run-unit-%: venv-ready
	@rm -rf $(run) && mkdir -p $(run)
	@$(call require,dv/unit/$*/test_$*.py $(if $(filter pytest,$(kind)),,rtl/include $(call unit_inputs,$*)),$(run)/sim.log)
	@if [ $(kind) = pytest ]; then \
	  echo "unit $*: pytest"; \
	  $(call run_logged,$(run),env PYTHONPYCACHEPREFIX=$(CURDIR)/$(BUILD)/pycache RAM_BUILD=$(run)/runs \
	    $(VENV_PYTHON) -m pytest -p no:cacheprovider -q dv/unit/$* --junitxml=$(run)/results.xml); \
	else \
	  $(call file_list,$(call unit_inputs,$*),$(run)); \
	  echo "unit $*: $(call unit_top,$*) on the simulator, seed $(SEED)"; \
	  $(call run_logged,$(run),env $(call cocotb_env,$(call unit_top,$*),$(call unit_modules,$*),$(run),dv/unit/$*) \
	    $(call sim_cocotb,$(call unit_top,$*),$(run)/files.f,$(SEED)) $(call random_init,$(call unit_top,$*))); \
	fi

# the transaction-level model's own tests
run-model-tests: run = $(BUILD)/model-tests
run-model-tests: venv-ready
	@rm -rf $(run) && mkdir -p $(run)
	@echo "model tests: pytest"
	@$(call run_logged,$(run),env PYTHONPYCACHEPREFIX=$(CURDIR)/$(BUILD)/pycache \
	  $(VENV_PYTHON) -m pytest -p no:cacheprovider -q dv/model --junitxml=$(run)/results.xml)

VERILATOR_ERROR_PATTERN := ^(\[[0-9]+\] )?%(Error|Fatal)
VERILATOR_FLAGS := --vpi --prefix Vtop -o Vtop --timescale 1ns/1ps \
	--assert --coverage-line --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style
# unit testbenches reach into the design
VERILATOR_SIM_FLAGS := $(VERILATOR_FLAGS) --public-flat-rw --timing
# The top-level tests touch only the signals made public in dv/top/tb_top.vlt.
# Every other net stays private, so Verilator can optimize the whole design.
# The model is compiled at -O1, each file on its own, and its construction at
# -O0. At -O2 the compiler spent over half an hour on a single file of the
# large clocked functions, which -O1 compiles in under a minute.
VERILATOR_TOP_FLAGS := $(VERILATOR_FLAGS) dv/top/tb_top.vlt --output-groups 0 \
	-MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0'
# start values of every variable: 0 zeros, 1 ones, 2 drawn from the seed
VERILATOR_RESET_VALUES ?= 2
# Verilator stops at its first $error unless given a limit, which would fail
# every later test of the run with the one that set it off.
VERILATOR_ERROR_LIMIT ?= 1000
# Under a parent make, Verilator leaves out -j and counts on the parent's job
# server, which hands no job to a recipe that is not a make call, so every
# build compiled one file at a time. The build gets its own jobs instead.
verilator_build = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL verilator --cc --exe --build
verilator_run_flags = +verilator+seed+$(SEED) +verilator+rand+reset+$(VERILATOR_RESET_VALUES) \
	+verilator+error+limit+$(VERILATOR_ERROR_LIMIT) +verilator+coverage+file+$(1)/coverage.dat

run-unit-verilator-%: run = $(BUILD)/unit-verilator/$*
run-unit-verilator-%: venv-ready
	@rm -rf $(run) && mkdir -p $(run)
	@if [ $(call unit_kind,$*) = pytest ]; then \
	  echo "unit $*: runs under pytest and has no toplevel for Verilator" | tee $(run)/sim.log >&2; exit 1; fi
	@$(call require,dv/unit/$*/test_$*.py rtl/include $(call unit_inputs,$*),$(run)/sim.log)
	@$(call file_list,$(call unit_inputs,$*),$(run))
	@echo "unit $*: $(call unit_top,$*) on Verilator, seed $(SEED)"
	@$(verilator_build) -j $(JOBS) -Mdir $(run)/obj --top-module $(call unit_top,$*) \
	  $(VERILATOR_SIM_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  -f $(run)/files.f $(COCOTB_SHARE)/lib/verilator/verilator.cpp > $(run)/build.log 2>&1 \
	  || { tail -n 40 $(run)/build.log; exit 1; }
	@$(call run_logged,$(run),env $(call cocotb_env,$(call unit_top,$*),$(call unit_modules,$*),$(run),dv/unit/$*) \
	  $(run)/obj/Vtop $(call verilator_run_flags,$(run)))
	@if [ -f $(run)/coverage.dat ]; then \
	  verilator_coverage --annotate $(run)/annotated $(run)/coverage.dat | grep -E '^ +(line|branch) ' || true; fi

.PHONY: venv-ready
venv-ready:
	@$(call require,$(VENV_PYTHON))

# top-level tests, one simulator run per test module; a module named
# test_*_random_init always starts from a random state

top_sources = rtl/cvy_top.f dv/checkers.f $(wildcard dv/top/sources.f) $(wildcard dv/top/tb_top.sv)
top_top = $(if $(wildcard dv/top/tb_top.sv),tb_top,cvy_top)

run-top-%: run = $(BUILD)/top/$*
run-top-%: venv-ready
	@rm -rf $(run) && mkdir -p $(run)
	@$(call require,rtl/include $(top_sources),$(run)/sim.log)
	@$(call file_list,$(top_sources),$(run))
	@echo "top $*: $(top_top) on the simulator, seed $(SEED)"
	@$(call run_logged,$(run),env $(call cocotb_env,$(top_top),$*,$(run),dv/top) \
	  $(call sim_cocotb,$(top_top),$(run)/files.f,$(SEED)) \
	  $(if $(filter %_random_init,$*),$(call sim_random_init,cvy_top,$(SEED)),$(call random_init,cvy_top)))

TOP_RUNS := $(if $(TOP_TESTS),$(addprefix $(BUILD)/top/,$(TOP_TESTS)),$(BUILD)/top/no-tests-in-dv-top)

.PHONY: top
top:
	@$(if $(TOP_TESTS),$(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix run-top-,$(TOP_TESTS)) || true,echo "no top-level tests in dv/top")
	@$(RESULTS) --total --error-pattern '$(SIM_ERROR_PATTERN)' $(TOP_RUNS)

# every unit and top-level test, in parallel, judged together

.PHONY: test
test:
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O \
	  run-model-tests $(addprefix run-unit-,$(TEST_UNITS)) $(addprefix run-top-,$(TOP_TESTS)) || true
	@$(RESULTS) --total --error-pattern '$(SIM_ERROR_PATTERN)' \
	  $(BUILD)/model-tests $(addprefix $(BUILD)/unit/,$(TEST_UNITS)) $(TOP_RUNS)

# lint: every shipped file list with its checkers

lint_top_args = -f rtl/cvy_top.f -f dv/checkers.f
lint_unit_files = rtl/include rtl/lib/lib.f rtl/$(1)/$(1).f rtl/$(1)/$(1)_chk.f
lint_unit_args = +incdir+rtl/include -f rtl/lib/lib.f $(addprefix -f ,$(wildcard rtl/lib/lib_chk.f)) \
	-f rtl/$(1)/$(1).f -f rtl/$(1)/$(1)_chk.f

.PHONY: lint
lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O lint-top $(addprefix lint-unit-,$(ALL_UNITS))
	@echo "lint passed"

.PHONY: lint-top
lint-top:
	@$(call require,rtl/include rtl/cvy_top.f dv/checkers.f dv/lint/verilator.vlt dv/lint/slang.f)
	@echo "lint top: Verilator"
	@$(VERILATOR_LINT) --top-module cvy_top $(lint_top_args)
	@echo "lint top: slang"
	@$(SLANG_LINT) --top cvy_top $(lint_top_args)

lint-unit-%:
	@$(call require,$(call lint_unit_files,$*) dv/lint/verilator.vlt dv/lint/slang.f)
	@echo "lint $*: Verilator"
	@$(VERILATOR_LINT) --top-module cvy_$* $(call lint_unit_args,$*)
	@echo "lint $*: slang"
	@$(SLANG_LINT) --top cvy_$* $(call lint_unit_args,$*)

# synthesis front end

.PHONY: elab
elab:
	@$(call require,rtl/include rtl/cvy_top.f)
	@mkdir -p $(BUILD)/elab
	@echo "elab cvy_top: synthesis front end"
	@$(call syn_elab,cvy_top,rtl/cvy_top.f) 2>&1 | tee $(BUILD)/elab/elab.log
	@echo "elab passed"

.PHONY: ci
ci: lint elab test mutants

# mutation runs of the table rows whose unit is enabled

.PHONY: mutants
mutants: venv-ready
	@$(call require,dv/mutants/mutants.tsv dv/known_failures.txt)
	@start=$$(date +%s); status=0; \
	$(VENV_PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --seed $(SEED) --work $(BUILD)/mutants \
	  --timeout $(RUN_TIMEOUT) --jobs $(JOBS) --error-pattern '$(SIM_ERROR_PATTERN)' \
	  --known dv/known_failures.txt || status=$$?; \
	echo "mutation runs: $$(( $$(date +%s) - start )) s"; \
	exit $$status

.PHONY: mutant-proofs
mutant-proofs: venv-ready
	@$(call require,dv/mutants/mutants.tsv)
	@$(VENV_PYTHON) scripts/mutants.py prove --jobs $(JOBS) --work $(BUILD)/mutants

# protocol models, outside ci

MODELS := commit_msg commit_pipe
MODEL_FLAGS_commit_msg := --deadlock-detection stuck
MODEL_FLAGS_commit_pipe := --deadlock-detection off
MODEL_CFLAGS := -std=c11 -O2 -mcx16 -pthread

.PHONY: model
model: $(addprefix model-,$(MODELS))

model-%:
	@$(call require,model/$*.m)
	@command -v rumur > /dev/null || { apt-get update -q && apt-get install -y -q rumur; }
	@mkdir -p $(BUILD)/model
	@echo "model $*"
	@rumur --quiet $(MODEL_FLAGS_$*) --output $(BUILD)/model/$*.c model/$*.m
	@cc $(MODEL_CFLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c -latomic
	@start=$$(date +%s); status=0; \
	$(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || status=$$?; \
	grep -v '^\s*thread [0-9]*:' $(BUILD)/model/$*.log | grep -A 3 -E 'Status:|State Space|error trace' | grep -v '^--$$'; \
	echo "model $*: $$(( $$(date +%s) - start )) s, log in $(BUILD)/model/$*.log"; \
	exit $$status

.PHONY: clean
clean:
	rm -rf $(BUILD)

# full-size synthesis and timing at the slow corner (600 MHz)

FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7)/lib/NLDM
ASAP7_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# standard cells first, because the first Liberty file sets the time unit
SYNTH_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(ASAP7_MACROS)))
SYNTH_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(addprefix $(ASAP7)/lef/,$(addsuffix .lef,$(ASAP7_MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DEFINES := CVY_MACROS
SYNTH_SDC := syn/cvy_top.sdc
SYNTH_INSTANCES := u_ing u_buf u_lkp u_sta u_mac u_rel u_egr u_csr

# make synth: the top, with every unit kept as a module of its own;
# make synth UNIT=buf [MODULE=cvy_buf_cells]: one unit, or a module of it
synth_name = $(if $(UNIT),$(if $(MODULE),$(MODULE),$(UNIT)),top)
synth_top = $(if $(UNIT),$(if $(MODULE),$(MODULE),cvy_$(UNIT)),cvy_top)
synth_list = $(if $(UNIT),rtl/lib/lib.f rtl/$(UNIT)/$(UNIT).f,rtl/cvy_top.f)

.PHONY: synth
synth: run = $(BUILD)/synth/$(synth_name)
synth: SYNTH_KEEP = $(if $(UNIT),,$(addprefix cvy_,$(RTL_UNITS)))
synth:
	@$(call require,rtl/include $(synth_list) $(SYNTH_SDC) $(SYNTH_LIBS) $(SYNTH_LEFS))
	@rm -rf $(run) && mkdir -p $(run)
	@$(call file_list,$(synth_list),$(run))
	@echo "synth $(synth_top): slow corner, $(JOBS) threads, log in $(run)/synth.log"
	@start=$$(date +%s); \
	$(call syn_full,$(synth_top),$(run)/files.f,$(SYNTH_SDC),$(run)) > $(run)/synth.log 2>&1 \
	  || { tail -n 30 $(run)/synth.log; echo "synth $(synth_top) failed" >&2; exit 1; }; \
	echo "synth $(synth_top): $$(( $$(date +%s) - start )) s"
	@python3 syn/timing_summary.py $(if $(UNIT),,$(addprefix --unit ,$(SYNTH_INSTANCES))) \
	  --macros '$(ASAP7_MACROS)' $(run) | tee $(run)/summary.txt

# place and route, outside ci: each unit as its own top, synthesized as by
# make synth and taken through the OpenROAD flow in $(BUILD)/pnr/<unit>/
# make pnr UNIT=buf [MODULE=cvy_buf_rdmux]: one unit, or a module of it in
# $(BUILD)/pnr/<module>/

PNR_UNITS := buf csr lkp ing mac rel sta egr
PNR_CORES ?= 3
PNR_PLATFORM := asap7

pnr_work = $(abspath $(BUILD))/pnr/$(1)
pnr_results = $(call pnr_work,$(1))/results/$(PNR_PLATFORM)/$(1)/base
pnr_logs = $(call pnr_work,$(1))/logs/$(PNR_PLATFORM)/$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/$(PNR_PLATFORM)/$(1)/base

# The flow gets the netlist and constraints in its results folder, and make
# is told they are up to date (-o), so it skips its own synthesis. It runs
# outside this make's job server and variables.
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/pnr/config.mk UNIT=$(pnr_unit) MODULE=$(MODULE) \
	SYNTH_DIR=$(abspath $(BUILD))/synth/$(1) \
	FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(call pnr_work,$(1)) NUM_CORES=$(PNR_CORES) \
	OPENROAD_EXE=$(PNR_OPENROAD_EXE) \
	-o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
	$(call pnr_logs,$(1))/6_report.log

.PHONY: pnr
pnr:
	$(if $(MODULE),$(if $(UNIT),,$(error MODULE=$(MODULE) needs its UNIT)))
	@status=0; for block in $(or $(MODULE),$(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory run-pnr-$$block || status=1; \
	done; exit $$status

run-pnr-%: run = $(call pnr_work,$*)
run-pnr-%: pnr_unit = $(if $(MODULE),$(UNIT),$*)
run-pnr-%: pnr_top = $(or $(MODULE),cvy_$*)
run-pnr-%:
	@$(call require,pnr/config.mk pnr/cvy_pnr.sdc pnr/corner_slack.tcl pnr/check_pnr.py pnr/macro_lef.py)
	@[ -x "$(PNR_OPENROAD_EXE)" ] || { echo "place and route tool not found" >&2; exit 1; }
	@$(MAKE) --no-print-directory synth UNIT=$(pnr_unit) MODULE=$(MODULE)
	@rm -rf $(run) && mkdir -p $(call pnr_results,$*)
	@cp $(BUILD)/synth/$*/netlist.v $(call pnr_results,$*)/1_2_yosys.v
	@cp pnr/cvy_pnr.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	@python3 pnr/macro_lef.py $(run)/lef $(addprefix $(ASAP7)/lef/,$(addsuffix .lef,$(ASAP7_MACROS)))
	@echo "pnr $(pnr_top): $(PNR_CORES) cores, log in $(run)/flow.log"
	@start=$$(date +%s); status=0; \
	$(call pnr_flow,$*) > $(run)/flow.log 2>&1 || status=$$?; \
	echo "pnr $(pnr_top): flow exit $$status, $$(( $$(date +%s) - start )) s" | tee $(run)/time.txt; \
	[ $$status = 0 ] || tail -n 30 $(run)/flow.log
	@python3 pnr/check_pnr.py --flow-status $$(grep -o 'exit [0-9]*' $(run)/time.txt | cut -d ' ' -f 2) \
	  $(call pnr_logs,$*) $(call pnr_reports,$*) | tee $(run)/summary.txt

# gate-level simulation of the netlist of make synth, from unknown values:
# the reset test of dv/gls and one top-level test with its testbench as is.
# The bound checkers are left out, because the signals they name are gone
# from the netlist. GLS_UNIT=<unit> takes that unit's module out of the
# netlist and runs it among the RTL of the other units.

GLS_NETLIST ?= $(BUILD)/synth/top/netlist.v
GLS_CELLS := $(sort $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v)) $(ASAP7)/verilog/stdcell/empty.v
GLS_TIMEOUT ?= 7200
GLS_RUNS := reset_x ethertype_not_tunnel

gls_module_reset_x := test_reset_x
gls_path_reset_x := dv/gls
gls_module_ethertype_not_tunnel := test_routing
gls_path_ethertype_not_tunnel := dv/top
gls_filter_ethertype_not_tunnel := test_ethertype_not_tunnel

gls_dir = $(BUILD)/gls$(if $(GLS_UNIT),/$(GLS_UNIT))
gls_unit_netlist = $(BUILD)/gls/$(GLS_UNIT)/cvy_$(GLS_UNIT).v
gls_design = $(if $(GLS_UNIT),$(gls_unit_netlist) rtl/cvy_top.f,$(GLS_NETLIST))

# the cell models come last, so their timescale does not carry into the
# netlist and the testbench
gls_sources = $(gls_design) dv/top/tb_top.sv dv/models/models.f $(GLS_CELLS)

.PHONY: gls
gls:
	$(if $(filter-out $(RTL_UNITS),$(GLS_UNIT)),$(error GLS_UNIT is one of $(RTL_UNITS)))
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix run-gls-,$(GLS_RUNS)) || true
	@$(RESULTS) --total --error-pattern '$(SIM_ERROR_PATTERN)' $(addprefix $(gls_dir)/,$(GLS_RUNS))

$(gls_unit_netlist): $(GLS_NETLIST) scripts/gls_unit.py rtl/top/cvy_top.v
	@mkdir -p $(@D)
	@echo "gls $(GLS_UNIT): cvy_$(GLS_UNIT) out of $(GLS_NETLIST)"
	@python3 scripts/gls_unit.py $(GLS_NETLIST) $(GLS_UNIT) rtl/top/cvy_top.v $@

run-gls-%: run = $(gls_dir)/$*
run-gls-%: venv-ready $(if $(GLS_UNIT),$(gls_unit_netlist))
	@rm -rf $(run) && mkdir -p $(run)
	@$(call require,rtl/include $(gls_sources) $(gls_path_$*)/$(gls_module_$*).py,$(run)/sim.log)
	@$(call file_list,$(gls_sources),$(run))
	@$(if $(GLS_UNIT),sed -i '\#^rtl/$(GLS_UNIT)/cvy_$(GLS_UNIT)\.v$$#d' $(run)/files.f)
	@echo "gls $*: $(if $(GLS_UNIT),cvy_$(GLS_UNIT) of )$(GLS_NETLIST) on the simulator, seed $(SEED)"
	@start=$$(date +%s); \
	$(call run_logged,$(run),env COCOTB_TEST_FILTER='$(gls_filter_$*)' \
	  $(call cocotb_env,tb_top,$(gls_module_$*),$(run),$(gls_path_$*)) \
	  /usr/bin/time -o $(run)/memory.txt -f 'peak %M kB' $(call sim_gls,tb_top,$(run)/files.f,$(SEED))); \
	echo "gls $*: $$(( $$(date +%s) - start )) s, $$(cat $(run)/memory.txt 2> /dev/null)" | tee $(run)/time.txt
run-gls-%: RUN_TIMEOUT = $(GLS_TIMEOUT)

# equivalence of each unit's netlist with its RTL, smallest unit first. The
# unit is synthesized as by make synth; EQ_NETLIST names another netlist of
# the same unit to compare instead, such as the routed one.

EQ_UNITS := buf csr lkp ing mac rel sta egr

.PHONY: equiv
equiv:
	$(if $(and $(EQ_NETLIST),$(filter-out 1,$(words $(UNIT)))),$(error EQ_NETLIST needs one UNIT))
	$(if $(MODULE),$(if $(UNIT),,$(error MODULE=$(MODULE) needs its UNIT)))
	@status=0; for block in $(or $(MODULE),$(UNIT),$(EQ_UNITS)); do \
	  $(MAKE) --no-print-directory run-equiv-$$block || status=1; \
	done; \
	$(if $(UNIT),,cat $(addsuffix /summary.txt,$(addprefix $(BUILD)/equiv/,$(EQ_UNITS))) 2> /dev/null || true;) \
	exit $$status

# The reset synchronizer of the register unit clears the unit's own
# registers, which a check with free registers cannot pair. Its registers are
# cut out of both designs, so the unit is checked with their states as inputs
# and their pins as outputs, and each cut cell is checked against a plain
# register.
EQ_CUT_csr := u_sync_reset.*

run-equiv-%: run = $(BUILD)/equiv/$*
run-equiv-%: eq_unit = $(if $(MODULE),$(UNIT),$*)
run-equiv-%: eq_top = $(or $(MODULE),cvy_$*)
run-equiv-%: netlist = $(or $(EQ_NETLIST),$(run)/synth/netlist.v)
run-equiv-%: cut = $(EQ_CUT_$*)
run-equiv-%: cuts = $(if $(cut),$(run)/in/cuts.txt)
run-equiv-%:
	@rm -rf $(run) && mkdir -p $(run)/in $(run)/synth
	@$(call require,rtl/include rtl/lib/lib.f rtl/$(eq_unit)/$(eq_unit).f $(SYNTH_SDC) $(SYNTH_LIBS) $(SYNTH_LEFS) $(EQ_NETLIST),$(run)/summary.txt)
	@$(call file_list,rtl/lib/lib.f rtl/$(eq_unit)/$(eq_unit).f,$(run)/synth)
	@echo "equivalence $(eq_top): synthesis, $(JOBS) threads, log in $(run)/synth/synth.log"
	@start=$$(date +%s); \
	$(call eq_synth,$(eq_top),$(run)/synth/files.f,$(SYNTH_SDC),$(run)/synth,$(run)/in/stages) \
	  > $(run)/synth/synth.log 2>&1 \
	  || { tail -n 30 $(run)/synth/synth.log; echo "equivalence $(eq_top): synthesis failed" | tee $(run)/summary.txt >&2; exit 1; }; \
	echo "equivalence $(eq_top): synthesis $$(( $$(date +%s) - start )) s"
	@$(call eq_reference,$(eq_top),$(run)/synth/files.f,$(run)/in/ref.v) > $(run)/reference.log 2>&1 \
	  || { tail -n 30 $(run)/reference.log; echo "equivalence $(eq_top): reference failed" | tee $(run)/summary.txt >&2; exit 1; }
	@$(if $(cut),mv $(run)/in/ref.v $(run)/whole_ref.v \
	  && $(call eq_cut_reference,$(run)/whole_ref.v,$(run)/in/ref.v,$(cut),$(cuts)) | sed 's/^/  /' \
	  || { echo "equivalence $(eq_top): reference not cut" | tee $(run)/summary.txt >&2; exit 1; },:)
	@echo "equivalence $(eq_top): netlist $(netlist)"
	@$(call eq_netlist,$(netlist),$(run)/in/netlist.v,$(cuts),$(run)/cells) > $(run)/netlist.txt \
	  || { echo "equivalence $(eq_top): netlist refused" | tee $(run)/summary.txt >&2; exit 1; }
	@sed 's/^/  /' $(run)/netlist.txt
	@$(call eq_job,$(eq_top),$(run),$(cuts)) | sed 's/^/  /'
	@start=$$(date +%s); status=0; \
	( $(call eq_run,$(run)) ) > $(run)/run.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	: > $(run)/cells.txt; \
	for cell in $(if $(cut),$$(ls -d $(run)/cells/*/)); do \
	  cell=$${cell%/}; cell_status=0; \
	  ( $(call eq_cell,$$cell) ) > $$cell/run.log 2>&1 || cell_status=$$?; \
	  echo "  cut cell $${cell##*/}: $$($(call eq_result,$$cell_status)) (exit $$cell_status)" >> $(run)/cells.txt; \
	  [ $$status != 0 ] || status=$$cell_status; \
	done; \
	result=$$($(call eq_result,$$status)); \
	echo "equivalence $(eq_top): $$result (exit $$status), $$(head -n 1 $(run)/netlist.txt), $$seconds s, netlist $(netlist)" \
	  > $(run)/summary.txt; \
	grep -h -E '$(EQ_SUMMARY_PATTERN)' $(run)/run.log | tail -n 6 | sed 's/^/  /' >> $(run)/summary.txt || true; \
	$(if $(cut),echo "  cut: $$(wc -l < $(cuts)) register bits of $(cut)" >> $(run)/summary.txt;) \
	cat $(run)/cells.txt >> $(run)/summary.txt; \
	cat $(run)/summary.txt; \
	[ $$status = 0 ]

# line and branch coverage on Verilator: every cocotb unit testbench and
# every top-level test, merged and judged over the shipped RTL

COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
# Each Verilator build runs its own make outside the job server. The unit
# builds run side by side with few jobs each, and the top, the longest build,
# starts first with all.
COVERAGE_BUILD_JOBS ?= 2
TOP_BUILD_JOBS ?= $(JOBS)
# unit models in as many grouped files as build jobs
COVERAGE_VERILATOR_FLAGS := -MAKEFLAGS OPT_FAST=-O1
coverage_settings = VERILATOR_SIM_FLAGS='$(VERILATOR_SIM_FLAGS) $(COVERAGE_VERILATOR_FLAGS)'

COVERAGE_UNITS = $(foreach unit,$(TEST_UNITS),$(if $(filter pytest,$(call unit_kind,$(unit))),,$(unit)))
COVERAGE_RUNS = $(addprefix $(BUILD)/unit-verilator/,$(COVERAGE_UNITS)) \
	$(addprefix $(BUILD)/top-verilator/,$(TOP_TESTS))
top_verilator = $(BUILD)/top-verilator

# one build of the top for every top-level test
.PHONY: build-top-verilator
build-top-verilator: venv-ready
	@rm -rf $(top_verilator)/obj && mkdir -p $(top_verilator)
	@$(call require,rtl/include $(top_sources) dv/top/tb_top.vlt,$(top_verilator)/build.log)
	@$(call file_list,$(top_sources),$(top_verilator))
	@echo "top: $(top_top) build on Verilator"
	@start=$$(date +%s); \
	$(verilator_build) -j $(TOP_BUILD_JOBS) -Mdir $(top_verilator)/obj --top-module $(top_top) \
	  $(VERILATOR_TOP_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  -f $(top_verilator)/files.f $(COCOTB_SHARE)/lib/verilator/verilator.cpp > $(top_verilator)/build.log 2>&1 \
	  || { tail -n 40 $(top_verilator)/build.log; exit 1; }; \
	echo "top: $(top_top) built in $$(( $$(date +%s) - start )) s"

run-top-verilator-%: run = $(top_verilator)/$*
run-top-verilator-%: build-top-verilator
	@rm -rf $(run) && mkdir -p $(run)
	@echo "top $*: $(top_top) on Verilator, seed $(SEED)"
	@start=$$(date +%s); \
	$(call run_logged,$(run),env $(call cocotb_env,$(top_top),$*,$(run),dv/top) \
	  $(top_verilator)/obj/Vtop $(call verilator_run_flags,$(run))); \
	echo "top $*: $$(( $$(date +%s) - start )) s" | tee $(run)/time.txt

.PHONY: top-verilator
top-verilator:
	@$(if $(TOP_TESTS),$(MAKE) --no-print-directory -k -j $(JOBS) -O $(coverage_settings) \
	  $(addprefix run-top-verilator-,$(TOP_TESTS)) || true,echo "no top-level tests in dv/top")
	@$(RESULTS) --total --error-pattern '$(VERILATOR_ERROR_PATTERN)' \
	  $(if $(TOP_TESTS),$(addprefix $(top_verilator)/,$(TOP_TESTS)),$(top_verilator)/no-tests-in-dv-top)

.PHONY: coverage
coverage: venv-ready
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) -O JOBS=$(COVERAGE_BUILD_JOBS) TOP_BUILD_JOBS=$(JOBS) \
	  $(coverage_settings) \
	  $(addprefix run-top-verilator-,$(TOP_TESTS)) $(addprefix run-unit-verilator-,$(COVERAGE_UNITS)) || true; \
	echo "coverage runs: $$(( $$(date +%s) - start )) s"
	@status=0; \
	$(RESULTS) --total --error-pattern '$(VERILATOR_ERROR_PATTERN)' $(COVERAGE_RUNS) || status=1; \
	$(VENV_PYTHON) scripts/coverage.py --minimum $(COVERAGE_MIN) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --output $(BUILD)/coverage $(COVERAGE_RUNS) || status=1; \
	exit $$status

# formal proofs: each SymbiYosys task runs in its own folder under
# build/formal, and any status but a pass fails the target

FORMAL_RUNS := sta_state sta_count sta_commit.order sta_commit.wrap sta_commit.full sta_commit.watch \
	rel_release.safety rel_release.lost rel_release.unit rel_release.reach
FORMAL_TIMEOUT ?= 1500

formal_file = $(firstword $(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))
formal_dir = $(BUILD)/formal/$(subst .,_,$(1))

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix run-formal-,$(FORMAL_RUNS)) || true; \
	echo "formal runs: $$(( $$(date +%s) - start )) s"
	@status=0; for run in $(FORMAL_RUNS); do \
	  dir=$(BUILD)/formal/$$(echo $$run | tr . _); \
	  result=$$(cut -d ' ' -f 1 $$dir/status 2> /dev/null || echo MISSING); \
	  echo "formal $$run: $$result"; \
	  [ "$$result" = PASS ] || status=1; \
	done; exit $$status

run-formal-%:
	@$(call require,formal/$(call formal_file,$*).sby rtl/include rtl/lib/lib.f)
	@rm -rf $(call formal_dir,$*) && mkdir -p $(BUILD)/formal
	@echo "formal $*: started"
	@timeout $(FORMAL_TIMEOUT) sby -f -d $(call formal_dir,$*) formal/$(call formal_file,$*).sby \
	  $(call formal_task,$*) > $(call formal_dir,$*).log 2>&1 || true
