# Team tool commands
#
# Included by the top-level Makefile, which sets TOP, BUILD, NPROC,
# MACRO_MODULES and the file lists before it includes this file.

# Simulator
SIM_DEFAULT := poppy
SIM_WRAPPER_poppy := tools/sim.sh

# Elaboration check
# Refuse latches, combinational loops, undriven and multiply driven nets in the
# synthesizable design. The macro models are trusted and kept as black boxes.
ELAB_FLAGS := --top $(TOP) --rules chip --no-latches --portable \
              --clock clk_i --reset rst_ni --threads $(NPROC)
ELAB_MACRO_FLAGS = $(foreach m,$(MACRO_MODULES),--ours rtl/macros/$(m).sv --blackbox $(m))
ELAB_CMD = gatesyn lint $(ELAB_FLAGS) $(ELAB_MACRO_FLAGS) -f $(RTL_LIST)

# Synthesis
# Arguments: build (full or reduced), output folder, threads, file list,
# constraints, top module, the units kept apart as one word, and macro names.
SYNTH_CMD = gatesyn tools/synth.tcl

# Summary lines of a synthesis log: cells, area and slack by the layout estimate
SYNTH_SUMMARY = grep -E "FLOW-04[0-2]" $(1) | cut -c1-200

# Router under the stock layout flow
ROUTER_EXE := $(shell command -v laypnr 2>/dev/null)

# Equivalence checker
# Arguments: scope (rtl or layout), working folder, synthesis folder, routed
# netlist, file list, top, build, threads and macro names. EQUIV_WALL_S sets the budget of each
# partition in seconds.
EQUIV_CMD := tools/eqcheck.sh

# Gate-level simulation
# Arguments: working folder, netlist, testbench top, seed, file list and the
# macro models.
GATESIM_CMD := tools/gatesim.sh

# Version lines of the four team tools
TOOL_VERSION_CMDS := for cmd in "gatesyn --version" "laypnr -version" "poppy --version" \
                         "eqcheck --version"; do $$cmd || echo "$$cmd: not available"; done

# Team tools that lint, test and elab need
CI_TOOLS := gatesyn poppy
