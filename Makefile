# ============================================================================
# Makefile  Lint, tests, elaboration, synthesis and layout
# ============================================================================

TOP       ?= hwd_dcls
RTL_F     ?= rtl/hwd_dcls.f
MACROS_F  ?= rtl/macros.f
SDC       ?= syn/hwd_dcls.sdc
BUILD     ?= build
JOBS      ?= $(shell nproc)
PYTHON    ?= python3
TOOLS_DIR := tools

# Seconds a single test may run
TEST_TIMEOUT ?= 600
# Names of tests to run, all when empty
TESTS        ?=
RUNNER_ARGS  ?=
COV_ARGS     ?=

include $(TOOLS_DIR)/tools.mk

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
MACROS_LIST   := $(wildcard $(MACROS_F))
MACRO_SOURCES := $(wildcard rtl/macros/*.v rtl/macros/*.sv)
MACRO_NAMES   := $(basename $(notdir $(MACRO_SOURCES)))
CLOCK_GATES   := $(basename $(notdir $(wildcard rtl/hwd_*clock_gate*.sv rtl/hwd_*clk_gate*.sv rtl/hwd_icg*.sv)))
ELAB_BLACKBOXES = $(MACRO_NAMES) $(CLOCK_GATES)

TB_TOP      := $(if $(wildcard dv/tb/hwd_tb_top.sv),hwd_tb_top,$(TOP))
TB_SOURCES  := $(wildcard dv/tb/*.cpp dv/tb/*.sv dv/model/*.cpp)
TB_INCLUDES := dv/tb dv/model
TB_DIR      := $(BUILD)/tb
TB_BIN      := $(TB_DIR)/V$(TB_TOP)
TB3_DIR     := $(BUILD)/tb3
TB3_BIN     := $(TB3_DIR)/V$(TB_TOP)
TBS_DIR     := $(BUILD)/tbs
TBS_BIN     := $(TBS_DIR)/V$(TB_TOP)

# The testbench's stuck-fault forces on the comparator alarms, the fence,
# the sequencer resets, the TCM write data, the commit-buffer address and
# the self-test slow every top test, so only the harness of kind tops and
# the coverage harnesses compile them.
TB_STUCK_POINTS := +define+HWD_TB_STUCK_POINTS

# Number of cores of the synthesized build, 2 or 3. Every result of the
# 3-core build has folders of its own (synth3, pnr3, eq3, gls3), so that no
# step takes it for the 2-core one.
CORES ?= 2

CORES_SUFFIX   := $(filter-out 2,$(CORES))
TOP_PARAMETERS := $(if $(filter 3,$(CORES)),CORES=3)
SYNTH_DIR      := $(BUILD)/synth$(CORES_SUFFIX)
PNR_DIR        := $(BUILD)/pnr$(CORES_SUFFIX)

.PHONY: all lint test elab model mutants synth pnr pnr-check pnr-latency eq gls coverage clean check-tools tb run-tests stuckat

all: lint test elab

check-tools:
	@missing=0; for tool in $(REQUIRED_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "found   $$tool"; \
	  else echo "MISSING $$tool"; missing=1; fi; done; exit $$missing

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) \
	$(wildcard rtl/lint/*.vlt) -f $(RTL_F) $(addprefix -f ,$(MACROS_LIST))
SLANG_LINT = slang --top $(TOP) -Weverything -Werror -q \
	$(addprefix -f ,$(wildcard rtl/lint/slang.f)) \
	-f $(RTL_F) $(addprefix -f ,$(MACROS_LIST))

VERILATOR_LINT_3 = $(VERILATOR_LINT) -GCORES=3
SLANG_LINT_3     = $(SLANG_LINT) -G CORES=3

RTL_FILES := $(wildcard rtl/*.sv rtl/macros/*.sv)

# Both linters run on the 2-core and the 3-core build, the format check on
# every file, and any one fails the target. The four linter runs are
# independent, so they run as parallel jobs, each into a log of its own.
LINT_DIR  := $(BUILD)/lint
LINT_RUNS := verilator slang verilator3 slang3

LINT_verilator  = $(VERILATOR_LINT)
LINT_slang      = $(SLANG_LINT)
LINT_verilator3 = $(VERILATOR_LINT_3)
LINT_slang3     = $(SLANG_LINT_3)

.PHONY: lint-runs $(addprefix lint-,$(LINT_RUNS))

lint-runs: $(addprefix lint-,$(LINT_RUNS))

$(addprefix lint-,$(LINT_RUNS)): lint-%:
	@{ echo "$(LINT_$*)"; $(LINT_$*); } > $(LINT_DIR)/$*.log 2>&1; echo $$? > $(LINT_DIR)/$*.rc

lint:
	@mkdir -p $(LINT_DIR); rm -f $(LINT_DIR)/*.rc; status=0; \
	$(MAKE) --no-print-directory -j $(JOBS) lint-runs; \
	for run in $(LINT_RUNS); do \
	  cat $(LINT_DIR)/$$run.log 2> /dev/null; \
	  test "$$(cat $(LINT_DIR)/$$run.rc 2> /dev/null)" = 0 || { echo "lint: $$run failed or did not run"; status=1; }; \
	done; \
	command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; status=1; }; \
	for file in $(RTL_FILES); do \
	  if ! verible-verilog-format $$file > $(BUILD)/lint.formatted 2> $(BUILD)/lint.syntax || [ -s $(BUILD)/lint.syntax ]; then \
	    head -n 3 $(BUILD)/lint.syntax; echo "lint: the formatter cannot parse $$file"; status=1; \
	  elif ! cmp -s $(BUILD)/lint.formatted $$file; then \
	    echo "lint: $$file is not in Verible format"; status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "lint: clean"; else echo "lint: FAILED"; fi; exit $$status

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK)
	$(call ELAB_CHECK_CORES,3)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The simulator builds no coverage counters, so make coverage runs the same
# top tests again on a Verilator build of the harness that counts lines,
# branches and cover points. Tests in the skip file are left out of it.
COV_DIR     := $(BUILD)/coverage
COV_TB_DIR  := $(COV_DIR)/tb
COV_TB_BIN  := $(COV_TB_DIR)/V$(TB_TOP)
COV_SOURCES := $(wildcard dv/coverage/*.sv dv/coverage/*.cpp)
COV_OPTIONS := dv/coverage/split.vlt --coverage-line --coverage-user --assert --x-assign unique --x-initial unique -Wno-fatal \
	+define+HWD_COVERAGE_BUILD
COV_SKIP    ?= dv/coverage/skip.txt

# The tests of the selection file run, and so does every test that it does
# not list. COV_ALL=1 runs every test instead and ranks them again, which
# rewrites that file (outside CI).
COV_SELECTION := dv/coverage/selection.txt
COV_ALL       ?=

# Constructors and initial code run once, so they are compiled without
# optimization, which takes most of the build time off the longest file. The
# evaluation code keeps -O1, and Verilator's data-flow pass stays on. At -O0
# a harness builds in 30% less processor time, but the top tests then take
# seven times as long. For the ranked selection that is about 140 s less
# build time against about 190 s more test time. Without the data-flow pass
# the 2-core harness once built in 6 to 15% less, and its tests took 1.7
# times as long. A later build without the pass took 238 s of processor
# time against 207 s and 212 s with it, so the pass stays on.
COV_TB_BUILD = verilator --cc --exe --build -j $(JOBS) $(COV_OPTIONS) $(TB_STUCK_POINTS) --output-groups 0 \
	--top-module $(TB_TOP) --Mdir $(COV_TB_DIR) -o $(notdir $(COV_TB_BIN)) \
	-CFLAGS "$(addprefix -I,$(abspath $(TB_INCLUDES)))" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
	-f $(RTL_F) $(addprefix -f ,$(MACROS_LIST)) $(TB_SOURCES) $(COV_SOURCES)
COV_TB_RUN   = $(COV_TB_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}

# The 3-core harness, counted into the same figures. No 3-core test uses
# the stuck-fault force points, so it is built without them.
COV_TB3_DIR   := $(COV_DIR)/tb3
COV_TB3_BIN   := $(COV_TB3_DIR)/V$(TB_TOP)
COV_TB3_BUILD = $(subst $(TB_STUCK_POINTS) ,,$(subst $(COV_TB_DIR),$(COV_TB3_DIR),$(COV_TB_BUILD))) -GCORES=3
COV_TB3_RUN   = $(COV_TB3_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}

# A harness that fails to build is reported, and the runner then fails every
# top test as not run, so the closing count is always printed.
# The harnesses compile the same testbench sources, so a compiler cache in
# the build folder serves the later builds. The coverage unit builds use
# it as well, for the simulation runtime that each of them compiles again. A
# caller that brings its own cache (the mutant copies) keeps it.
HARNESS_CACHE = $(if $(OBJCACHE),,$(if $(shell command -v ccache),env OBJCACHE=ccache \
	CCACHE_DIR=$(abspath $(BUILD))/ccache CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1))

# Builds of the harness for each core count listed, where 2s is the 2-core
# harness with the stuck-fault force points
TB_CORES ?= 2 2s 3

.PHONY: tb-2 tb-2s tb-3

tb: $(addprefix tb-,$(TB_CORES))

tb-2:
	@mkdir -p $(TB_DIR)
	@rm -f $(TB_BIN)
	@if [ -z "$(filter %.cpp,$(TB_SOURCES))" ]; then \
	  echo "tb: no harness sources in dv/tb, top tests cannot run"; \
	elif $(HARNESS_CACHE) $(TB_BUILD) > $(TB_DIR)/build.log 2>&1; then \
	  echo "tb: built $(TB_BIN)"; \
	else \
	  tail -n 40 $(TB_DIR)/build.log; echo "tb: build failed, see $(TB_DIR)/build.log"; \
	fi

tb-2s:
	@mkdir -p $(TBS_DIR)
	@rm -f $(TBS_BIN)
	@if [ -z "$(filter %.cpp,$(TB_SOURCES))" ]; then \
	  echo "tb: no harness sources in dv/tb, stuck-point tests cannot run"; \
	elif $(HARNESS_CACHE) $(TBS_BUILD) > $(TBS_DIR)/build.log 2>&1; then \
	  echo "tb: built $(TBS_BIN)"; \
	else \
	  tail -n 40 $(TBS_DIR)/build.log; echo "tb: stuck-point build failed, see $(TBS_DIR)/build.log"; \
	fi

tb-3:
	@mkdir -p $(TB3_DIR)
	@rm -f $(TB3_BIN)
	@if [ -z "$(filter %.cpp,$(TB_SOURCES))" ]; then \
	  echo "tb: no harness sources in dv/tb, 3-core tests cannot run"; \
	elif $(HARNESS_CACHE) $(TB3_BUILD) > $(TB3_DIR)/build.log 2>&1; then \
	  echo "tb: built $(TB3_BIN)"; \
	else \
	  tail -n 40 $(TB3_DIR)/build.log; echo "tb: 3-core build failed, see $(TB3_DIR)/build.log"; \
	fi

RUN_TESTS = $(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	--out $(BUILD)/tests --top-bin $(TB_BIN) --top-run '$(TB_RUN)' \
	--tops-bin $(TBS_BIN) --tops-run '$(TBS_RUN)' \
	--top3-bin $(TB3_BIN) --top3-run '$(TB3_RUN)' --unit-build '$(UNIT_BUILD)' --unit-run '$(UNIT_RUN)' \
	--unit-dut '$(UNIT_DUT)' --rtl $(RTL_F) $(addprefix --rtl ,$(MACROS_LIST)) $(RUNNER_ARGS) $(TESTS)

test: tb
	$(RUN_TESTS)

# Tests alone, on a harness that is already built
run-tests:
	$(RUN_TESTS)

# ----------------------------------------------------------------------------
# Protocol models, mutants, coverage
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --out $(BUILD)/mutants

# The runner fills in {sources}, {top}, {mdir}, {binary}, {seed}, {database}
# and {args}.
# Some unit tests force an input port of the unit under test, which Verilator
# reports as ASSIGNIN and refuses unless that warning is off.
# Verilator's data-flow pass stays on here too. Without it the voting unit
# built in a third of the processor time and the comparator unit in 70%, but
# their tests ran 1.4 to 5.5 times as long, which cost more than that saved.
COV_UNIT_BUILD = verilator --binary --timing -j 2 $(COV_OPTIONS) -Wno-ASSIGNIN {sources} \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	--top-module {top} --Mdir {mdir} -o {binary}
COV_UNIT_RUN   = {binary} {args} +verilator+rand+reset+2 +verilator+seed+{seed} \
	+verilator+coverage+file+{database}

coverage:
	@for tool in verilator verilator_coverage; do \
	  command -v $$tool > /dev/null || { echo "coverage: $$tool not found"; exit 1; }; done
	$(PYTHON) dv/scripts/coverage.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --out $(COV_DIR) \
	  --top-bin $(COV_TB_BIN) --top-build '$(HARNESS_CACHE) $(COV_TB_BUILD)' --top-run '$(COV_TB_RUN)' \
	  --top3-bin $(COV_TB3_BIN) --top3-build '$(HARNESS_CACHE) $(COV_TB3_BUILD)' --top3-run '$(COV_TB3_RUN)' \
	  --unit-build '$(HARNESS_CACHE) $(COV_UNIT_BUILD)' --unit-run '$(COV_UNIT_RUN)' \
	  --rtl $(RTL_F) $(addprefix --rtl ,$(MACROS_LIST)) --shipped $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt $(if $(wildcard $(COV_SKIP)),--skip $(COV_SKIP)) \
	  $(if $(COV_ALL),,$(addprefix --selection ,$(wildcard $(COV_SELECTION)))) $(COV_ARGS) $(TESTS)
	$(if $(COV_ALL),$(if $(TESTS),,$(PYTHON) dv/scripts/rank_coverage.py --data $(COV_DIR)/data \
	  --times $(COV_DIR)/times.tsv --shipped $(RTL_F) --exclusions dv/coverage/exclusions.txt \
	  --out $(COV_SELECTION)))

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW    := $(addprefix $(ASAP7_LIB_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS    := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(filter fakeram% fakeregfile%,$(MACRO_NAMES))))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter 2 3,$(CORES))" || { echo "synth: CORES is 2 or 3"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/summary.txt
	SYNTH_TOP=$(TOP) SYNTH_FILE_LIST=$(RTL_F) SYNTH_SDC=$(SDC) SDC_PRE_PLACEMENT=1 \
	SYNTH_LIBS="$(ASAP7_SLOW) $(MACRO_LIBS)" SYNTH_OUT=$(SYNTH_DIR) SYNTH_THREADS=$(JOBS) \
	SYNTH_PARAMETERS="$(TOP_PARAMETERS)" \
	  $(SYNTH_RUN) || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@test -s $(SYNTH_DIR)/summary.txt || { echo "synth: no report"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

# The router runs the stock flow on the synthesized netlist, and the report
# reader then fails the target on any missing report or figure out of range.
pnr: synth
	@test -n "$(filter 2 3,$(CORES))" || { echo "pnr: CORES is 2 or 3"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: the router is not on PATH"; exit 1; }
	@mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(TOP).v) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
	  WORK_HOME=$(abspath $(PNR_DIR))
	$(PYTHON) syn/check_layout.py --work $(PNR_DIR) --design $(TOP)

# Reports of a finished layout, read again
pnr-check:
	$(PYTHON) syn/check_layout.py --work $(PNR_DIR) --design $(TOP)

# Output and input slack of a finished layout with the core_io latency moved
# to each figure of PNR_LATENCIES, in ps
PNR_LATENCIES ?= 387
PNR_LATENCY_REPORT := $(PNR_DIR)/reports/asap7/$(TOP)/base/6_latency_slack.rpt

pnr-latency:
	@test -s $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.spef || { echo "pnr-latency: no finished layout in $(PNR_DIR)"; exit 1; }
	@rm -f $(PNR_LATENCY_REPORT)
	LATENCIES="$(PNR_LATENCIES)" $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(TOP).v) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
	  WORK_HOME=$(abspath $(PNR_DIR)) \
	  RUN_SCRIPT=$(abspath syn/latency_slack.tcl) RUN_LOG_NAME_STEM=6_latency_slack run > /dev/null
	@test -s $(PNR_LATENCY_REPORT) || { echo "pnr-latency: no report"; exit 1; }
	@! grep -q none $(PNR_LATENCY_REPORT) || { echo "pnr-latency: a check has no path"; exit 1; }
	@cat $(PNR_LATENCY_REPORT)

# ----------------------------------------------------------------------------
# Equivalence and gate-level simulation
# ----------------------------------------------------------------------------
EQ_DIR     ?= $(BUILD)/eq$(CORES_SUFFIX)
GLS_DIR    := $(BUILD)/gls$(CORES_SUFFIX)
PNR_RESULT := $(PNR_DIR)/results/asap7/$(TOP)/base

# The routed netlist by default; EQ_NETLIST=$(SYNTH_DIR)/$(TOP).v checks the
# synthesized one. Only a proof passes: a difference or no answer fails.
# Every register bit of the RTL is first looked up in the netlist by name,
# and only listed unread ones may be absent. With EQ_REGISTERS=free the proof
# then matches registers as it finds them. EQ_REGISTERS=paired pairs them one
# to one by name instead, which has not given an answer on this block.
EQ_NETLIST   ?= $(PNR_RESULT)/6_final.v
EQ_REGISTERS ?= free
EQ_THREADS   ?= 4
EQ_UNREAD    := syn/unread_registers.txt $(if $(CORES_SUFFIX),syn/unread_registers$(CORES_SUFFIX).txt)

eq:
	@test -n "$(filter 2 3,$(CORES))" || { echo "eq: CORES is 2 or 3"; exit 1; }
	@test -s $(EQ_NETLIST) || { echo "eq: no netlist $(EQ_NETLIST)"; exit 1; }
	@test -d $(SYNTH_DIR)/stages || { echo "eq: no synthesis stages in $(SYNTH_DIR)"; exit 1; }
	@test -n "$(filter free paired,$(EQ_REGISTERS))" || { echo "eq: EQ_REGISTERS is free or paired"; exit 1; }
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	cp -al $(SYNTH_DIR)/stages $(EQ_DIR)/in/stages
	$(EQ_REF) || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }
	$(PYTHON) syn/check_registers.py --reference $(EQ_DIR)/in/ref.v \
	  --netlist $(EQ_DIR)/in/net.v $(addprefix --unread ,$(EQ_UNREAD)) \
	  $(if $(filter paired,$(EQ_REGISTERS)),--paired $(EQ_DIR)/in/ref_paired.v $(EQ_DIR)/in/net_paired.v)
	$(EQ_JOB)
	@if $(EQ_RUN); then echo "eq: $(EQ_NETLIST) is equivalent to the RTL"; \
	else status=$$?; tail -n 20 $(EQ_DIR)/run.log; \
	  echo "eq: FAILED with exit code $$status, see $(EQ_DIR)"; exit 1; fi

GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_PACKAGES    = rtl/hwd_pkg.sv
GLS_NETLIST    ?= $(SYNTH_DIR)/$(TOP).v

# The netlist is reset from unknown values and every control output must be
# known from the release on.
gls:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST)"; exit 1; }
	@test -n "$(filter %empty.v,$(wildcard $(GLS_CELL_MODELS)))" || { echo "gls: no cell models"; exit 1; }
	@mkdir -p $(GLS_DIR)
	$(GLS_RESET_RUN) > $(GLS_DIR)/reset.log 2>&1 || { tail -n 40 $(GLS_DIR)/reset.log; exit 1; }
	@grep -q "gls reset: PASS" $(GLS_DIR)/reset.log || { tail -n 40 $(GLS_DIR)/reset.log; exit 1; }
	@grep "gls reset:" $(GLS_DIR)/reset.log

# One fault-free lockstep test of the top harness on the netlist, built with
# GATE_LEVEL, so that the probes read the netlist's registers and nothing is
# forced. Not part of CI, because it needs a synthesized netlist.
GLS_TOP_DIR     := $(GLS_DIR)/top
GLS_TOP_BIN     := $(GLS_TOP_DIR)/V$(TB_TOP)
GLS_TOP_PROBES  := $(GLS_TOP_DIR)/hwd_gls_probes.svh
GLS_TOP_NAME    := $(GLS_TOP_DIR)/netlist.txt
GLS_TOP_SOURCES := dv/tb/hwd_tb_top.sv $(wildcard dv/tb/*.cpp dv/model/*.cpp)
GLS_TOP_TESTS   ?= $(if $(filter 3,$(CORES)),top3.smoke,top.lock.smoke_s1)
# The 3-core netlist runs top3 tests alone. The runner needs a 2-core
# harness, so it is given none, and a top test asked for there is not run.
GLS_TOP_HARNESS  = $(if $(filter 3,$(CORES)),--top-bin '' --top-run '' --top3-bin $(GLS_TOP_BIN) \
	--top3-run '$(GLS_TOP_RUN)',--top-bin $(GLS_TOP_BIN) --top-run '$(GLS_TOP_RUN)')
GLS_TOP_TIMEOUT ?= 7200

.PHONY: gls-top gls-top-build

gls-top: gls-top-build
	$(PYTHON) dv/scripts/run_tests.py --jobs 1 --timeout $(GLS_TOP_TIMEOUT) \
	  --out $(GLS_DIR)/tests $(GLS_TOP_HARNESS) \
	  --unit-build '$(UNIT_BUILD)' --unit-run '$(UNIT_RUN)' $(GLS_TOP_TESTS)

# The path of the netlist is kept in a file that changes with it, so that a
# build for another netlist is never taken as up to date.
gls-top-build:
	@test -s $(GLS_NETLIST) || { echo "gls-top: no netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_TOP_DIR)
	@echo "$(abspath $(GLS_NETLIST))" | cmp -s - $(GLS_TOP_NAME) || \
	  echo "$(abspath $(GLS_NETLIST))" > $(GLS_TOP_NAME)
	@$(MAKE) --no-print-directory $(GLS_TOP_BIN)

$(GLS_TOP_PROBES): $(GLS_TOP_NAME) $(GLS_NETLIST) dv/gls/hwd_gls_probes.svh.in dv/gls/probes.py
	$(PYTHON) dv/gls/probes.py --netlist $(GLS_NETLIST) \
	  --template dv/gls/hwd_gls_probes.svh.in --out $@

$(GLS_TOP_BIN): $(GLS_TOP_PROBES) $(GLS_TOP_SOURCES) $(MACRO_SOURCES) $(GLS_PACKAGES)
	@test -n "$(filter %empty.v,$(wildcard $(GLS_CELL_MODELS)))" || { echo "gls-top: no cell models"; exit 1; }
	@rm -f $@
	$(GLS_TOP_BUILD) > $(GLS_TOP_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(GLS_TOP_DIR)/build.log; echo "gls-top: build failed, see $(GLS_TOP_DIR)/build.log"; exit 1; }
	@echo "gls-top: built $@"

clean:
	rm -rf $(BUILD)/tb $(BUILD)/tbs $(BUILD)/tb3 $(BUILD)/tests $(BUILD)/synth $(BUILD)/pnr $(BUILD)/mutants $(BUILD)/coverage $(BUILD)/eq $(BUILD)/gls \
	  $(BUILD)/synth3 $(BUILD)/pnr3 $(BUILD)/eq3 $(BUILD)/gls3

# ----------------------------------------------------------------------------
# Stuck-at coverage of the checker trees and fence gate
# ----------------------------------------------------------------------------
# CORES=3 measures the 3-core comparator, its verdict stage and the fence in
# a folder of its own. Both builds share the environment and the compiled
# kernel of the 2-core folder.
STUCKAT_DIR   ?= $(BUILD)/stuckat$(filter-out 2,$(CORES))
STUCKAT_VENV  ?= $(BUILD)/stuckat/venv
STUCKAT_NUMBA ?= $(BUILD)/stuckat/numba
STUCKAT_TCL   := dv/stuckat/netlists$(filter-out 2,$(CORES)).tcl
STUCKAT_ISSUE := $(if $(filter 3,$(CORES)),Single stuck-at faults of the 3-core build,At least 99% of single stuck-at faults)

# The fault simulator needs Python 3.12 or later, which is not the default
# python3 here, so the first interpreter that runs and is new enough is used.
stuckat:
	@mkdir -p $(STUCKAT_DIR) $(BUILD)/stuckat
	@if [ ! -x $(STUCKAT_VENV)/bin/python ]; then \
	  for python in python3.13 python3.12 /usr/bin/python3.13 /usr/bin/python3.12; do \
	    if $$python -c 'import sys; sys.exit(sys.version_info < (3, 12))' 2> /dev/null; then \
	      $$python -m venv $(STUCKAT_VENV) && break; fi; done; \
	fi
	@test -x $(STUCKAT_VENV)/bin/python || { echo "stuckat: no Python 3.12 or later"; exit 1; }
	@if ! cmp -s dv/stuckat/requirements.txt $(STUCKAT_VENV)/requirements.txt; then \
	  $(STUCKAT_VENV)/bin/pip install -q -r dv/stuckat/requirements.txt && \
	  cp dv/stuckat/requirements.txt $(STUCKAT_VENV)/requirements.txt; fi
	@$(STUCKAT_TRACE) > $(STUCKAT_DIR)/trace.txt 2> $(STUCKAT_DIR)/trace.log || \
	  { tail -n 20 $(STUCKAT_DIR)/trace.log; echo "stuckat: the self-test trace did not run"; exit 1; }
	STUCKAT_OUT=$(STUCKAT_DIR) TMPDIR=/tmp yosys -q -l $(STUCKAT_DIR)/yosys.log -c $(STUCKAT_TCL)
	@status=0; NUMBA_CACHE_DIR=$(abspath $(STUCKAT_NUMBA)) $(STUCKAT_VENV)/bin/python dv/stuckat/stuckat.py --netlists $(STUCKAT_DIR) \
	  --trace $(STUCKAT_DIR)/trace.txt --out $(STUCKAT_DIR) --jobs $(JOBS) --cores $(CORES) || status=$$?; \
	if [ $$status -eq 3 ] && grep -q '^   \* - $(STUCKAT_ISSUE)' doc/known_issues.rst; then \
	  echo "stuckat: the missed target is listed in doc/known_issues.rst"; \
	elif [ $$status -ne 0 ]; then echo "stuckat: FAILED"; exit 1; fi

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
FORMAL_DIR   := $(BUILD)/formal
FORMAL_SBY   := $(wildcard dv/formal/*.sby)
# Listing the tasks costs about a second of processor time in every make
# run, which the mutant copies pay twice each, so only the formal goals do it.
FORMAL_GOALS := $(filter formal formal-%,$(MAKECMDGOALS))
FORMAL_TASKS := $(if $(FORMAL_GOALS),$(foreach job,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(job)))/,$(shell sby --dumptasks $(job) 2> /dev/null))))
EQY_DIR      := $(BUILD)/eqy
EQY_JOBS     := $(basename $(notdir $(wildcard dv/eqy/*.eqy)))

.PHONY: formal formal-runs formal-times

# Every task of every job and every equivalence run is started, up to JOBS at
# once, and any result but PASS fails the target, so an undecided or
# timed-out proof counts as a failure.
formal:
	@mkdir -p $(FORMAL_DIR) $(EQY_DIR)
	@test -n "$(FORMAL_SBY)" || { echo "formal: no proof jobs in dv/formal"; exit 1; }
	@test $(words $(FORMAL_TASKS)) -ge $(words $(FORMAL_SBY)) || { echo "formal: a job lists no tasks"; exit 1; }
	@rm -f $(FORMAL_DIR)/*.result $(EQY_DIR)/*.result
	@$(MAKE) --no-print-directory -k -j $(JOBS) formal-runs; \
	status=0; \
	for run in $(subst /,_,$(FORMAL_TASKS)); do \
	  test -s $(FORMAL_DIR)/$$run.result || { echo "[$$run] no result"; status=1; continue; }; \
	  echo "$$(cat $(FORMAL_DIR)/$$run.result), $$(cat $(FORMAL_DIR)/$$run.cpu 2> /dev/null) s CPU"; \
	  grep -q 'DONE (PASS' $(FORMAL_DIR)/$$run.result || status=1; \
	done; \
	for run in $(EQY_JOBS); do \
	  test -s $(EQY_DIR)/$$run.result || { echo "[eqy $$run] no result"; status=1; continue; }; \
	  echo "$$(cat $(EQY_DIR)/$$run.result), $$(cat $(EQY_DIR)/$$run.cpu 2> /dev/null) s CPU"; \
	  grep -q 'DONE (PASS' $(EQY_DIR)/$$run.result || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: all proofs passed"; \
	else echo "formal: FAILED, see $(FORMAL_DIR) and $(EQY_DIR)"; fi; exit $$status

# Children's user and system time from the times builtin, in seconds
CPU_SECONDS = awk 'NR == 2 { total = 0; for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); \
	total += part[1] * 60 + part[2] } printf "%.1f\n", total }'

# The CPU seconds of the last run of every task, written back to the file
# that orders the tasks
formal-times:
	@{ printf '# %s\n# times.tsv  CPU seconds of each proof task in its last run\n# %s\n\n' \
	    $(RULE) $(RULE); \
	  for run in $(FORMAL_TASKS); do file=$(FORMAL_DIR)/$$(echo $$run | tr / _).cpu; \
	    test -s $$file && printf '%-20s %8s\n' $$run "$$(cat $$file)"; done; \
	  for run in $(EQY_JOBS); do file=$(EQY_DIR)/$$run.cpu; \
	    test -s $$file && printf '%-20s %8s\n' eqy/$$run "$$(cat $$file)"; done; true; } > $(FORMAL_TIMES)

RULE := ============================================================================

# Tasks start longest first, by the CPU seconds of their last measured run.
# A task with no entry starts before them, as it may be long.
FORMAL_TIMES := dv/formal/times.tsv
FORMAL_ORDER := $(shell sed 's/\#.*//' $(FORMAL_TIMES) 2> /dev/null | sort -k2 -g -r | awk 'NF == 2 {print $$1}')
FORMAL_ALL   := $(addprefix eqy/,$(EQY_JOBS)) $(FORMAL_TASKS)
FORMAL_RUNS  := $(filter-out $(FORMAL_ORDER),$(FORMAL_ALL)) \
	$(foreach run,$(FORMAL_ORDER),$(filter $(run),$(FORMAL_ALL)))

formal-runs: $(foreach run,$(FORMAL_RUNS),$(if $(filter eqy/%,$(run)),formal-$(run),formal-task/$(run)))

# One proof task. Each task gets a folder of its own, because the status
# database that the tasks of one job share under a common prefix failed with
# a disk I/O error when they ran in parallel.
# The times builtin gives the processor time of the task. It runs in the
# recipe's own shell, because in a pipeline it would count a fresh subshell.
formal-task/%:
	@job=$(firstword $(subst /, ,$*)); task=$(lastword $(subst /, ,$*)); \
	TMPDIR=/tmp sby -f --prefix $(FORMAL_DIR)/$$job-$$task/$$job dv/formal/$$job.sby $$task \
	  > $(FORMAL_DIR)/$${job}_$$task.log 2>&1; \
	grep -h 'DONE (' $(FORMAL_DIR)/$${job}_$$task.log | sed 's/^SBY *[0-9:]* //' \
	  > $(FORMAL_DIR)/$${job}_$$task.result; \
	times > $(FORMAL_DIR)/$${job}_$$task.times; \
	$(CPU_SECONDS) $(FORMAL_DIR)/$${job}_$$task.times > $(FORMAL_DIR)/$${job}_$$task.cpu

# A waived mutant against the original, on a mutant copy made from its row
# of the mutant table. A partition input that one side leaves undriven reads
# as undefined and can hide a difference, so it fails the run. A black box
# whose instances differ in width has some ports cut to the width of another
# instance, which leaves bits unproved, so that fails the run as well.
formal-eqy/%:
	@$(PYTHON) dv/eqy/mutate.py --table dv/mutants/table.tsv --id $$(echo $* | tr a-z A-Z) \
	  --out-dir $(EQY_DIR)/$* > $(EQY_DIR)/$*.log 2>&1 && \
	eqy -f -j $(JOBS) -d $(EQY_DIR)/$*/work dv/eqy/$*.eqy >> $(EQY_DIR)/$*.log 2>&1; \
	times > $(EQY_DIR)/$*.times; $(CPU_SECONDS) $(EQY_DIR)/$*.times > $(EQY_DIR)/$*.cpu; \
	grep -h 'DONE (' $(EQY_DIR)/$*.log | sed 's/^EQY *[0-9:]* //; s/^/[eqy $*] /' > $(EQY_DIR)/$*.result; \
	if grep -q 'contains [0-9]* unused' $(EQY_DIR)/$*.log; then \
	  echo "[eqy $*] FAILED, a partition has an undriven input" > $(EQY_DIR)/$*.result; fi; \
	if grep -q 'Resizing cell port' $(EQY_DIR)/$*.log; then \
	  echo "[eqy $*] FAILED, a black box port was cut to another width" > $(EQY_DIR)/$*.result; fi
