# Korat-TIC build, lint, test and synthesis. Tool command lines are in tools/flow.mk, and every
# target writes below build/.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

include tools/flow.mk

BUILD := build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
OPEN_TOOLS := $(PYTHON) $(VERILATOR) verilator_coverage $(SLANG) $(VERIBLE_FORMAT) cc sby yosys \
  yices-smt2

# design
DESIGN_TOP := kt_top
DESIGN_FILES := rtl/kt_top.f

# SRAM macros that the RAM wrappers can pick, and their simulation models
MACROS := \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist
MACRO_MODELS := dv/models/models.f
MACRO_MODEL_FILES := $(wildcard dv/models/*.sv)

# testbenches: dv/unit/<unit>/files.f with top tb_<unit>, and dv/tb/files.f with top tb_top
UNIT_LISTS := $(wildcard dv/unit/*/files.f)
TOP_LIST := $(wildcard dv/tb/files.f)

.PHONY: all lint test elab coverage formal synth pnr gls mutants check-tools versions format clean
all: lint test elab

# Lint: Verilator -Wall and slang on the design, which is read with the behavioral macro models
# in place of the macros, and on every testbench file list. Waivers are in lint/, each with its
# reason. Every check runs, and the target fails if any of them fails.
LINT_DIR := $(BUILD)/lint
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall lint/verilator.vlt
VERILATOR_TB_LINT := $(VERILATOR_LINT) --timing --timescale 1ns/1ps
SLANG_LINT := $(SLANG) -f lint/slang.f
SLANG_TB_LINT := $(SLANG_LINT) -f lint/slang_tb.f

lint:
	@mkdir -p $(LINT_DIR)
	@status=0; \
	check() { \
	  local name=$$1; shift; \
	  if "$$@" > $(LINT_DIR)/$$name.log 2>&1; then \
	    echo "PASS  lint $$name"; \
	  else \
	    echo "FAIL  lint $$name ($(LINT_DIR)/$$name.log)"; status=1; \
	  fi; \
	}; \
	check verilator_$(DESIGN_TOP) $(VERILATOR_LINT) -f $(DESIGN_FILES) -f $(MACRO_MODELS) \
	  --top-module $(DESIGN_TOP); \
	check slang_$(DESIGN_TOP) $(SLANG_LINT) -f $(DESIGN_FILES) -f $(MACRO_MODELS) \
	  --top $(DESIGN_TOP); \
	for list in $(UNIT_LISTS) $(TOP_LIST); do \
	  dir=$$(dirname $$list); top=tb_$$(basename $$dir); \
	  [ "$$dir" = dv/tb ] && top=tb_top; \
	  check verilator_$$top $(VERILATOR_TB_LINT) -f $$list --top-module $$top; \
	  check slang_$$top $(SLANG_TB_LINT) -f $$list --top $$top; \
	done; \
	exit $$status

# Test: every unit testbench and every test of dv/tests/top_tests.txt under the simulator, and
# the same testbenches built and run once more by Verilator. Known failures are listed with
# their reasons in dv/tests/known_fail.txt. TESTS=name.. runs only tests whose names start so.
TEST_JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 300
BUILD_TIMEOUT ?= 900
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
VLT_BUILD := $(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique --coverage-line --coverage-user -j 1 \
  -f {files} {cmodels} --top-module {top} {options} -Mdir {dir} -o sim
VLT_PARAM := -G{name}={value}
VLT_RUN := {dir}/sim +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+100 \
  +verilator+coverage+file+{dir}/coverage_{run}.dat {plusargs}
VLT_CC = cc -O2 -fPIC -I$(VERILATOR_ROOT_DIR)/include/vltstd -c {source} -o {obj}

test:
	$(PYTHON) dv/run_tests.py --out $(BUILD)/test --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(BUILD_TIMEOUT) \
	  --sim '$(SIM_RUN)' --sim-param='$(SIM_PARAM)' --sim-random-start='$(SIM_RANDOM_START)' \
	  --dut $(DESIGN_TOP) --verilator-build '$(VLT_BUILD)' --verilator-param='$(VLT_PARAM)' \
	  --verilator-run '$(VLT_RUN)' --cc '$(VLT_CC)' $(TESTS)

# Coverage: line and branch coverage of rtl/ from the Verilator runs of the last make test, with
# the exclusions of dv/coverage/exclusions.txt. It fails without coverage data.
COVERAGE_GOAL ?= 90
coverage:
	$(PYTHON) dv/coverage/score.py --data $(BUILD)/test/verilator --out $(BUILD)/coverage \
	  --goal $(COVERAGE_GOAL)

# Formal: every SymbiYosys job of dv/formal/, each in its own folder below build/formal. A job
# that fails, errors or ends without a proof fails the target.
SBY ?= sby
FORMAL_JOBS := $(wildcard dv/formal/*.sby)
formal:
	@mkdir -p $(BUILD)/formal
	@[ -n "$(FORMAL_JOBS)" ] || { echo "FAIL  formal: no jobs in dv/formal"; exit 1; }
	@for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  ( $(SBY) -f -d $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1; \
	    echo $$? > $(BUILD)/formal/$$name.code ) & \
	done; \
	wait; \
	status=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  if [ "$$(cat $(BUILD)/formal/$$name.code)" = 0 ] \
	     && grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then \
	    echo "PASS  formal $$name"; \
	  else \
	    echo "FAIL  formal $$name ($(BUILD)/formal/$$name.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# Elab: synthesis reads the whole design and refuses latches, combinational loops, undriven and
# multiply driven nets. The macros stay black boxes.
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) 2>&1 | tee $(BUILD)/elab/elab.log

# Synth: full synthesis at the slow corner (1.08 V, 125 C) with the macros as black boxes from
# their Liberty files. SYNTH_TOP, SYNTH_FILES, SYNTH_SDC and SYNTH_RESET can name a smaller
# design.
PDK_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_TOP ?= $(DESIGN_TOP)
SYNTH_FILES ?= $(DESIGN_FILES)
SYNTH_SDC ?= syn/kt_top.sdc
SYNTH_RESET ?= rst_ni
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_STAGES ?=
SYNTH_LIBS = $(PDK_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach macro,$(MACROS),$(PDK_REF)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
SYNTH_LEFS = $(PDK_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  $(PDK_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
  $(foreach macro,$(MACROS),$(PDK_REF)/sg13g2_sram/lef/$(macro).lef)

ifneq ($(filter synth pnr gls,$(MAKECMDGOALS)),)
ifeq ($(PDK_ROOT),)
$(error make $(MAKECMDGOALS) needs PDK_ROOT, the folder that holds ihp-sg13g2)
endif
endif

synth: $(SYNTH_LIBS) $(SYNTH_LEFS)
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/summary.txt
	DESIGN_NAME=$(SYNTH_TOP) $(SYNTH_RUN) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@echo "--- synthesis summary ($(SYNTH_DIR))"
	@cat $(SYNTH_DIR)/summary.txt
	@$(SYNTH_ESTIMATE)

# Layout of one unit (PNR_UNIT) or of kt_top: synthesis with hints for the equivalence check,
# then the router under the OpenROAD flow scripts with syn/config.mk and syn/kt_top.sdc, the pass
# check of syn/pnr_check.py on the flow's reports, and the proof that the routed netlist equals
# the RTL. Every step runs, and the target fails if any of them fails. Not part of CI.
PNR_UNIT ?= kt_capture
PNR_CORES ?= 3
# the reset to start the equivalence proof from (empty: registers paired without a reset)
PNR_EQUIV_RESET ?=
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_NETLIST = $(PNR_DIR)/flow/results/ihp-sg13g2/$(PNR_UNIT)/base/6_final.v

ifneq ($(filter pnr,$(MAKECMDGOALS)),)
ifeq ($(FLOW_HOME),)
$(error make pnr needs FLOW_HOME, the flow folder of OpenROAD-flow-scripts)
endif
endif

pnr: $(SYNTH_LIBS) $(SYNTH_LEFS)
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(PNR_UNIT) SYNTH_DIR=$(PNR_DIR)/synth \
	  SYNTH_STAGES=$(PNR_DIR)/synth/stages > $(PNR_DIR)/synth.log 2>&1
	@cat $(PNR_DIR)/synth/summary.txt
	@status=0; \
	if $(LAYOUT_RUN) > $(PNR_DIR)/flow.log 2>&1; then \
	  echo "PASS  router $(PNR_UNIT)"; \
	else \
	  echo "FAIL  router $(PNR_UNIT) ($(PNR_DIR)/flow.log)"; status=1; \
	fi; \
	$(PYTHON) syn/pnr_check.py --flow $(PNR_DIR)/flow --design $(PNR_UNIT) \
	  --summary $(PNR_DIR)/summary.txt || status=1; \
	if $(EQUIV_RUN); then \
	  echo "PASS  equivalence of the routed $(PNR_UNIT)" | tee -a $(PNR_DIR)/summary.txt; \
	else \
	  echo "FAIL  equivalence of the routed $(PNR_UNIT) ($(PNR_DIR)/equiv)" | tee -a $(PNR_DIR)/summary.txt; \
	  status=1; \
	fi; \
	exit $$status

# Gate-level runs of the synthesized kt_top (the netlist of the last make synth) in the simulator,
# from unknown values: the top-level test GLS_TEST, and dv/gls/tb_gls_reset.sv, which fails on an
# unknown control output after reset. Each passes only on its RESULT line with checks above 0 and
# no errors. SYNTH_DIR can name a folder that holds another netlist of kt_top as kt_top.v, such
# as the routed one. Not part of CI.
GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(GLS_DIR)/kt_top_netlist.v
GLS_CELL_MODELS = $(PDK_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(PDK_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v
GLS_TEST ?= recip_one
GLS_SEED ?= 1
GLS_TIMEOUT ?= 3600
gls_run = $(subst {plusargs},$(2),$(subst {top},$(1),$(GLS_RUN)))

gls:
	@[ -f $(SYNTH_DIR)/$(DESIGN_TOP).v ] || { echo "FAIL  gls: no $(SYNTH_DIR)/$(DESIGN_TOP).v, run make synth first"; exit 1; }
	@mkdir -p $(GLS_DIR)
	sed 's/^module $(DESIGN_TOP) *(/module $(DESIGN_TOP)_netlist(/' $(SYNTH_DIR)/$(DESIGN_TOP).v > $(GLS_NETLIST)
	@status=0; \
	run() { \
	  local name=$$1; shift; local code=0; \
	  timeout $(GLS_TIMEOUT) "$$@" > $(GLS_DIR)/$$name.log 2>&1 || code=$$?; \
	  local result=$$(grep -E '^RESULT ' $(GLS_DIR)/$$name.log | tail -1); \
	  if [[ $$code -eq 0 && "$$result" =~ checks=([0-9]+)\ errors=0$$ && $${BASH_REMATCH[1]} -gt 0 ]]; then \
	    echo "PASS  gls $$name: $$result"; \
	  else \
	    echo "FAIL  gls $$name: $${result:-no RESULT line} (exit code $$code, $(GLS_DIR)/$$name.log)"; status=1; \
	  fi; \
	}; \
	run $(GLS_TEST) $(call gls_run,tb_top,+TEST=$(GLS_TEST) +SEED=$(GLS_SEED)); \
	run reset $(call gls_run,tb_gls_reset,); \
	exit $$status

# Mutants: deliberate one-line faults of dv/mutants/mutants.tsv, each in a copy of rtl/.
# ROWS=M011.. runs only those rows.
MUTANT_JOBS ?= $(TEST_JOBS)
PROOF_TIMEOUT ?= 1800

mutants:
	$(PYTHON) dv/mutants/run --sim '$(SIM_RUN)' --sim-param='$(SIM_PARAM)' \
	  --sim-random-start='$(SIM_RANDOM_START)' --dut $(DESIGN_TOP) --check '$(SIM_CHECK)' \
	  --timeout $(TEST_TIMEOUT) --proof-timeout $(PROOF_TIMEOUT) --jobs $(MUTANT_JOBS) $(ROWS)

# Long runs. SIMULATOR=verilator runs the same top-level testbench built by Verilator instead of
# the simulator of tools/flow.mk. The build is kept in build/long/verilator and made again when
# a source changes.
SIMULATOR ?= sim
LONG_DIR := $(BUILD)/long
LONG_TIMEOUT ?= 7200
LONG_SEED ?= 1
LONG_VLT_DIR := $(LONG_DIR)/verilator
LONG_VLT_SOURCES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/tb/* dv/model/* dv/models/*)
LONG_VLT_BUILD := $(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -j 2 -f $(TOP_LIST) --top-module tb_top -Mdir $(LONG_VLT_DIR) -o sim

ifeq ($(SIMULATOR),verilator)
LONG_BINARY := $(LONG_VLT_DIR)/sim
long_run = $(LONG_BINARY) +verilator+seed+$(2) +verilator+rand+reset+2 +verilator+error+limit+100 \
  +TEST=$(1) +SEED=$(2) $(3)
else ifeq ($(SIMULATOR),sim)
LONG_BINARY :=
long_run = $(subst {plusargs},+TEST=$(1) +SEED=$(2) $(3),$(subst {options},,$(subst {seed},$(2),\
  $(subst {top},tb_top,$(subst {cmodels},,$(subst {files},$(TOP_LIST),$(SIM_RUN)))))))
else
$(error SIMULATOR must be sim or verilator)
endif

$(LONG_VLT_DIR)/sim: $(LONG_VLT_SOURCES)
	@mkdir -p $(LONG_VLT_DIR)
	@echo "Verilator build of tb_top ($(LONG_VLT_DIR)/build.log)"
	@$(LONG_VLT_BUILD) > $(LONG_VLT_DIR)/build.log 2>&1 || { tail -20 $(LONG_VLT_DIR)/build.log; exit 1; }

# Streaming and reconfiguration targets, the long forms of the CI tests stream_four and
# reconfig. Each runs one test and passes only on its RESULT line with checks above 0 and no
# errors. Not part of CI.
LONG_TEST_streaming := streaming_full
LONG_TEST_reconfig := reconfig_full

.PHONY: streaming reconfig
streaming reconfig: $(LONG_BINARY)
	@mkdir -p $(LONG_DIR)
	@log=$(LONG_DIR)/$@.log; status=0; \
	timeout $(LONG_TIMEOUT) $(call long_run,$(LONG_TEST_$@),$(LONG_SEED)) > $$log 2>&1 || status=$$?; \
	grep -E '^(STREAMING|RECONFIG) ' $$log || true; \
	result=$$(grep -E '^RESULT ' $$log | tail -1); \
	echo "$${result:-no RESULT line} (exit code $$status, $$log)"; \
	[[ $$status -eq 0 && "$$result" =~ checks=([0-9]+)\ errors=0$$ && $${BASH_REMATCH[1]} -gt 0 ]]

# Resolution and precision targets of the requirements, also outside CI. Each runs one top-level
# test with dumps and scores them with NumPy against the macro model's true edge times. The
# precision score takes sigma_t from the last resolution run. PRECISION_INPUTS can set other
# inputs (+INPUT<c>_HZ=<Hz>), and PRECISION_LIMITATION names the channels that are scored
# apart as a stated limitation (channel 3's near-commensurate input by default).
# RESOLUTION_HITS and PRECISION_HITS give log2 of the calibration hits. Only 20 measures the
# targets, and fewer hits serve short diagnostic runs.
RESOLUTION_DIR ?= $(BUILD)/resolution
RESOLUTION_HITS ?= 20
PRECISION_DIR ?= $(BUILD)/precision
PRECISION_HITS ?= 20
PRECISION_INPUTS ?=
PRECISION_LIMITATION ?= 3
SCORE_SEED ?= 61

.PHONY: resolution precision
resolution: $(LONG_BINARY)
	@mkdir -p $(RESOLUTION_DIR)
	@status=0; timeout $(LONG_TIMEOUT) $(call long_run,resolution,$(SCORE_SEED),+HITS=$(RESOLUTION_HITS) \
	  +STAMP_DUMP=$(RESOLUTION_DIR)/stamps.csv +FE_DUMP=$(RESOLUTION_DIR)/captures.csv \
	  +RESULT_DUMP=$(RESOLUTION_DIR)/results.csv) \
	  > $(RESOLUTION_DIR)/sim.log 2>&1 || status=$$?; echo $$status > $(RESOLUTION_DIR)/sim.exit
	$(PYTHON) dv/scripts/score_resolution.py --dir $(RESOLUTION_DIR)

precision: $(LONG_BINARY)
	@mkdir -p $(PRECISION_DIR)
	@status=0; timeout $(LONG_TIMEOUT) $(call long_run,precision,$(SCORE_SEED),+HITS=$(PRECISION_HITS) \
	  $(PRECISION_INPUTS) +RESULT_DUMP=$(PRECISION_DIR)/results.csv +STAMP_DUMP=$(PRECISION_DIR)/stamps.csv \
	  +TABLE_DUMP=$(PRECISION_DIR)/tables.csv +FE_DUMP=$(PRECISION_DIR)/captures.csv) \
	  > $(PRECISION_DIR)/sim.log 2>&1 || status=$$?; echo $$status > $(PRECISION_DIR)/sim.exit
	$(PYTHON) dv/scripts/score_precision.py --dir $(PRECISION_DIR) --resolution $(RESOLUTION_DIR)/summary.json \
	  $(addprefix --limitation ,$(PRECISION_LIMITATION))

# tools that lint, test and elab need
check-tools:
	@missing=0; \
	for tool in $(FLOW_TOOLS) $(OPEN_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "missing on PATH: $$tool"; missing=1; fi; \
	done; \
	exit $$missing

versions:
	@$(FLOW_VERSIONS)
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(VERIBLE_FORMAT) --version | head -1

# Verible formatting of RTL files, FILES=rtl/x.sv.. (all of rtl/ by default)
FILES ?= $(wildcard rtl/*.sv)
format:
	$(VERIBLE_FORMAT) --flagfile lint/verible_format.flags --inplace $(FILES)

clean:
	rm -rf $(BUILD)
