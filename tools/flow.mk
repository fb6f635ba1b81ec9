# Command lines of the team's simulator, synthesis, layout and equivalence tools.
# The Makefile names the design, file lists and PDK views; everything tool-specific is here.

# tools that lint, test and elab need on PATH
FLOW_TOOLS := poppy gatesyn

# versions, for tools/README.rst and the CI log
FLOW_VERSIONS := for tool in poppy gatesyn laypnr eqcheck; do \
  if command -v $$tool > /dev/null; then $$tool --version | head -1; \
  else echo "$$tool: not on PATH"; fi; done

# Simulator. One call compiles and runs a testbench in four-state logic and exits non-zero on
# $error or a failed assertion. The test runner fills in the fields in braces.
SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps --threads 1 --build-threads 1
SIM_RUN = $(SIM) $(SIM_FLAGS) -f {files} {cmodels} --top {top} --seed {seed} {options} {plusargs}
# one parameter of the testbench top, and a start of the design module from random contents
SIM_PARAM = -G{name}={value}
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module {dut}
# compile and elaborate only, to tell a design that does not build from a failing test
SIM_CHECK = $(SIM) $(SIM_FLAGS) --lint-only -f {files} --top {top} {options}

# Synthesis elaboration check: no latch, loop, undriven or multiply driven net. The macro models
# are read as trusted files and kept as black boxes.
SYN := gatesyn
ELAB_RUN = $(SYN) lint --top $(DESIGN_TOP) --rules chip --no-latches --threads 2 \
  $(addprefix --ours ,$(MACRO_MODEL_FILES)) $(addprefix --blackbox ,$(MACROS)) \
  -f $(DESIGN_FILES)

# Full synthesis by tools/synth.tcl, which writes the netlist and reports into SYNTH_DIR
SYNTH_RUN = $(SYN) tools/synth.tcl top $(SYNTH_TOP) files $(SYNTH_FILES) sdc $(SYNTH_SDC) \
  out $(SYNTH_DIR) libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" reset "$(SYNTH_RESET)" \
  hierarchy "$(SYNTH_HIERARCHY)" stages "$(SYNTH_STAGES)"

# the layout-based slack estimate that synthesis prints at its end
SYNTH_ESTIMATE = grep -h 'FLOW-04[0-2]' $(SYNTH_DIR)/synth.log

# Layout: the stock OpenROAD flow scripts, with laypnr standing in for openroad and the
# synthesized netlist in place of their own synthesis. The flow's folders go below PNR_DIR/flow.
LAYOUT_EXE := $(shell command -v laypnr)
LAYOUT_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PNR_UNIT=$(PNR_UNIT) WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES)

# Equivalence of a routed netlist with its RTL, by tools/equiv.sh
EQUIV_RUN = tools/equiv.sh $(PNR_UNIT) $(PNR_NETLIST) $(PNR_DIR)/synth/stages $(PNR_DIR)/equiv \
  $(DESIGN_FILES) $(MACRO_MODELS) $(firstword $(SYNTH_LIBS)) "$(MACROS)" $(PNR_CORES) \
  $(PNR_EQUIV_RESET)

# Gate-level runs of a netlist with the PDK's cell models, their timing checks and delays off
GLS_RUN = $(SIM) $(SIM_FLAGS) -nospecify -f dv/gls/files.f $(GLS_NETLIST) \
  $(addprefix -v ,$(GLS_CELL_MODELS)) --top {top} --seed $(GLS_SEED) {plusargs}
