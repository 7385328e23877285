FLOW_TOOLS := gatesyn poppy eqcheck laypnr

# simulation; the test runner fills in the fields in braces
SIM := poppy
SIM_RUN = poppy sim --timescale 1ns/1ps --top {top} --seed {seed}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# elaboration checks on the sources
ELAB_CMD = gatesyn lint --rules chip --no-latches \
	$(addprefix --blackbox ,$(MACROS)) $(addprefix --ours ,$(MODEL_FILES))

# synthesis, driven by the SYNTH_* variables that the Makefile exports; the
# run record turns a constraint that fails to apply into a failed run
SYNTH_CMD = gatesyn --run-record $(BUILD)/synth/synth.run.json tools/synth.tcl
SYNTH_REPORT = python3 tools/synth_report.py

TOOL_VERSIONS = for tool in $(FLOW_TOOLS); do $$tool --version | grep -v '^generated-by'; done

# layout: the stock flow of OpenROAD-flow-scripts, with laypnr in place of
# openroad; layout_rc.tcl has the port delays follow the clock tree
LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	OPENROAD_EXE=$(shell command -v laypnr) LAYER_PARASITICS_FILE=$(abspath tools/layout_rc.tcl)

# equivalence of a routed netlist with its RTL
EQUIV_CMD = tools/equiv.sh

# gate-level simulation: the cell models carry timing checks that the netlist,
# which has no delays annotated, would only trip
SIM_GATE_OPTIONS = -nospecify
