# Brandenburg-EVB build and checks

SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

TOP := evb_top
BUILD := build
NPROC := $(shell nproc)
RTL_LIST := rtl/evb.f
MACRO_MODULES := $(basename $(notdir $(wildcard rtl/macros/*.sv)))

include tools/tools.mk

# Lint
# Both builds that are shipped are linted. The macro models are read beside
# the synthesizable list because the RAM wrappers instantiate them.
LINT_DEFINES_full :=
LINT_DEFINES_reduced := +define+EVB_BUILD_REDUCED
LINT_SOURCES = -f $(RTL_LIST) $(wildcard rtl/macros/*.sv)
VERILATOR_LINT_FLAGS := --lint-only -Wall --quiet --top-module $(TOP)
SLANG_LINT_FLAGS := --top $(TOP) -Wextra -Werror --quiet

# Tests
# SIM selects the simulator hook; the default is the team simulator.
SIM ?= $(SIM_DEFAULT)
SIM_WRAPPER_verilator := dv/verilator_sim.sh
SIM_WRAPPER := $(SIM_WRAPPER_$(SIM))
TEST_FOLDERS := $(sort $(wildcard dv/units/*/)) $(wildcard dv/tb/)
ifneq ($(UNIT),)
TEST_FOLDERS := $(firstword $(wildcard dv/units/$(UNIT)/ dv/$(UNIT)/) dv/units/$(UNIT)/)
endif

# Testbench build under Verilator
# Warnings stay visible but do not stop a testbench build, because the RTL is
# held to -Wall by the lint target and testbench code is not. The generated
# C++ is split into small files, which dv/verilator_sim.sh compiles in
# VERILATOR_JOBS jobs at a low optimization level.
VERILATOR_JOBS ?= 3
VERILATOR_SIM_FLAGS := --assert --x-assign unique --x-initial unique \
                       -Wno-fatal --quiet -O2 \
                       --output-split 20000 --output-split-cfuncs 2000
export VERILATOR_SIM_FLAGS VERILATOR_JOBS

.PHONY: help lint elab test model synth pnr versions check-tools clean formal formal-all mutants coverage

help:
	@echo "make lint       Verilator and slang on the full and reduced builds"
	@echo "make test       every test folder (UNIT=<folder> for one, SIM=verilator)"
	@echo "make elab       synthesis elaboration checks on the full build"
	@echo "make mutants    planted test bugs of the units whose tests pass"
	@echo "make coverage   line and branch coverage of the RTL under Verilator"
	@echo "make formal     SymbiYosys proofs listed for CI, at the formal build"
	@echo "make formal-all every SymbiYosys proof, the long ones included"
	@echo "make model      Murphi protocol models"
	@echo "make synth      full-size synthesis with area and timing reports"
	@echo "make pnr        reduced build through synthesis, layout and its checks"
	@echo "make equiv      equivalence of the routed reduced netlist with the RTL, unit by unit"
	@echo "                (equiv-rtl: RTL against synthesis; equiv-layout: synthesis against layout)"
	@echo "make gatesim    smoke test and reset check on the synthesized reduced netlist"
	@echo "make versions   versions of the tools in use"

lint:
	@status=0; \
	for build in full reduced; do \
	    defines=$$( [[ $$build == reduced ]] && echo "$(LINT_DEFINES_reduced)" || true ); \
	    echo "lint: Verilator, $$build build"; \
	    verilator $(VERILATOR_LINT_FLAGS) $$defines $(LINT_SOURCES) || status=1; \
	    echo "lint: slang, $$build build"; \
	    slang $(SLANG_LINT_FLAGS) $$defines $(LINT_SOURCES) || status=1; \
	done; \
	if [[ $$status -ne 0 ]]; then echo "lint: FAILED"; exit 1; fi
	@echo "lint: clean"

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP), full build, black boxes: $(MACRO_MODULES)"
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab/elab.log
	@echo "elab: clean"

test:
	@echo "test: $(SIM) on $(words $(TEST_FOLDERS)) folders"
	dv/run_tests.sh --wrapper $(SIM_WRAPPER) --out $(BUILD)/test/$(SIM) \
	    --jobs $(NPROC) $(TEST_FOLDERS)

model:
	bash dv/murphi/run.sh

synth:
	@mkdir -p $(BUILD)/synth
	@echo "synth: $(TOP), full build, slow corner"
	@rm -f $(BUILD)/synth/*.rpt
	$(SYNTH_CMD) full $(BUILD)/synth $(NPROC) $(RTL_LIST) syn/constraints.sdc \
	    $(TOP) "" $(MACRO_MODULES) 2>&1 | tee $(BUILD)/synth/synth.log
	@echo "synth: reports in $(BUILD)/synth"
	@$(call SYNTH_SUMMARY,$(BUILD)/synth/synth.log)

# Layout of the reduced build
# Synthesis keeps the units and the reset synchronizers as modules of their
# own, so that equivalence is proved unit by unit. The flow takes the flat
# netlist of pnr-synth and redoes every layout stage.
# PNR_RESUME=1 keeps the stages that have finished, so a layout that stopped
# continues where it stopped.
PNR_UNITS := evb_reset_sync evb_ingress evb_cell_alloc evb_buffer evb_frag_store \
             evb_event_table evb_timeout evb_admit evb_busy evb_sched evb_egress evb_csr
PNR_DIR := $(CURDIR)/$(BUILD)/pnr
PNR_NETLIST := $(PNR_DIR)/synth/$(TOP).v
PNR_STAGES := $(PNR_DIR)/synth/stages
PNR_RESULTS := $(PNR_DIR)/results/asap7/evb_reduced/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/evb_reduced/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
           OPENROAD_EXE=$(ROUTER_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
           NUM_CORES=$(NPROC)
PNR_KEEP := -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
PNR_UNITS_NETLIST := $(PNR_DIR)/synth/$(TOP).units.v
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v

.PHONY: pnr-synth pnr-layout pnr-check equiv equiv-rtl equiv-layout gatesim

pnr:
	@$(MAKE) --no-print-directory pnr-synth pnr-layout
	@failed=""; \
	for step in pnr-check equiv gatesim; do \
	    echo "pnr: $$step"; \
	    $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	if [[ -n $$failed ]]; then echo "pnr: FAILED:$$failed"; exit 1; fi
	@echo "pnr: passed"

pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)/synth
	@rm -rf $(PNR_STAGES)
	@echo "pnr: synthesis of the reduced build"
	$(SYNTH_CMD) reduced $(PNR_DIR)/synth $(NPROC) $(RTL_LIST) syn/constraints.sdc \
	    $(TOP) "$(PNR_UNITS)" $(MACRO_MODULES) 2>&1 | tee $(PNR_DIR)/synth/synth.log
	@$(call SYNTH_SUMMARY,$(PNR_DIR)/synth/synth.log)

pnr-layout:
	@test -n "$(ROUTER_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist, run make pnr-synth"; exit 1; }
	@echo "pnr: layout flow, log in $(PNR_DIR)/flow.log"
	$(PNR_FLOW) $(if $(PNR_RESUME),$(PNR_KEEP)) finish 2>&1 | tee $(if $(PNR_RESUME),-a) $(PNR_DIR)/flow.log

pnr-check:
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr: no routed layout"; exit 1; }
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/final_checks.tcl RUN_LOG_NAME_STEM=final_checks run
	@echo "pnr: report in $(PNR_REPORTS)/final_checks.rpt"

# The RTL is proved against the synthesized netlist unit by unit, which needs
# no layout, and the synthesized netlist against the routed one.
equiv:
	@failed=""; \
	for step in equiv-rtl equiv-layout; do \
	    $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	if [[ -n $$failed ]]; then echo "equiv: FAILED:$$failed"; exit 1; fi
	@echo "equiv: passed"

equiv-rtl:
	@test -f $(PNR_UNITS_NETLIST) || { echo "equiv: no netlist, run make pnr-synth"; exit 1; }
	$(EQUIV_CMD) rtl $(PNR_DIR)/equiv/rtl $(PNR_DIR)/synth - $(RTL_LIST) $(TOP) \
	    reduced $(NPROC) $(MACRO_MODULES) 2>&1 | tee $(PNR_DIR)/equiv_rtl.log

equiv-layout:
	@test -f $(EQUIV_NETLIST) || { echo "equiv: no routed netlist at $(EQUIV_NETLIST)"; exit 1; }
	$(EQUIV_CMD) layout $(PNR_DIR)/equiv/layout $(PNR_DIR)/synth $(EQUIV_NETLIST) $(RTL_LIST) \
	    $(TOP) reduced $(NPROC) $(MACRO_MODULES) 2>&1 | tee $(PNR_DIR)/equiv_layout.log

gatesim:
	@test -f $(PNR_NETLIST) || { echo "gatesim: no netlist, run make pnr-synth"; exit 1; }
	$(GATESIM_CMD) $(PNR_DIR)/gatesim $(PNR_NETLIST) tb_evb_top_smoke 1 dv/gatesim/files.f \
	    $(wildcard rtl/macros/*.sv)

versions:
	@$(TOOL_VERSION_CMDS)
	@verilator --version
	@slang --version

# Tools that lint, test and elab need on the machine
check-tools:
	@for tool in verilator verilator_coverage slang verible-verilog-format cc python3 sby \
	    $(CI_TOOLS); do \
	    if command -v $$tool > /dev/null; then \
	        echo "found $$tool"; \
	    else \
	        echo "ERROR: $$tool is not installed" >&2; exit 1; \
	    fi; \
	done

clean:
	rm -rf $(BUILD)

# Formal proofs
# CI runs the jobs listed in dv/formal/ci_proofs.txt, one name a line.
# formal-all runs every job in dv/formal, the long ones included, with a
# longer limit per job, because the block jobs take minutes to build.
FORMAL_LIST := dv/formal/ci_proofs.txt
FORMAL_ALL_TIMEOUT ?= 3600

formal:
	@proofs=$$(sed -e 's/#.*//' $(FORMAL_LIST) 2> /dev/null | xargs); \
	if [[ -z $$proofs ]]; then echo "formal: no proofs listed in $(FORMAL_LIST)"; exit 1; fi; \
	echo "formal: the proofs listed in $(FORMAL_LIST)"; \
	bash dv/formal/run.sh $$proofs

formal-all:
	FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-$(FORMAL_ALL_TIMEOUT)} bash dv/formal/run.sh

mutants:
	MUTANT_JOBS=$(NPROC) bash dv/mutants/run.sh

coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage $(NPROC)
