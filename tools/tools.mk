# ============================================================================
# tools.mk  Commands of the synthesis, layout and simulation tools
# ============================================================================

# ----------------------------------------------------------------------------
# Tools that CI needs on PATH
# ----------------------------------------------------------------------------
REQUIRED_TOOLS := poppy gatesyn verilator slang

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Macro models are trusted and kept as black boxes, as synthesis sees them.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_SOURCES)) \
	$(addprefix --blackbox ,$(ELAB_BLACKBOXES)) \
	-f $(RTL_F)

# The same check on another value of CORES
ELAB_CHECK_CORES = $(ELAB_CHECK) -G CORES=$(1)

# ----------------------------------------------------------------------------
# Top harness
# ----------------------------------------------------------------------------
TB_BUILD = poppy verilate --cc --exe --build -j $(JOBS) \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	--top-module $(TB_TOP) --Mdir $(TB_DIR) -o $(notdir $(TB_BIN)) \
	-CFLAGS "-O2 $(addprefix -I,$(abspath $(TB_INCLUDES)))" \
	-f $(RTL_F) $(addprefix -f ,$(MACROS_LIST)) $(TB_SOURCES)

# The runner fills in {args} and {seed}.
TB_RUN = $(TB_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}

# The same harness with three cores
TB3_BUILD = poppy verilate --cc --exe --build -j $(JOBS) \
	--assert --x-assign unique --x-initial unique -Wno-fatal -GCORES=3 \
	--top-module $(TB_TOP) --Mdir $(TB3_DIR) -o $(notdir $(TB3_BIN)) \
	-CFLAGS "-O2 $(addprefix -I,$(abspath $(TB_INCLUDES)))" \
	-f $(RTL_F) $(addprefix -f ,$(MACROS_LIST)) $(TB_SOURCES)

TB3_RUN = $(TB3_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}

# The 2-core harness with the stuck-fault force points
TBS_BUILD = poppy verilate --cc --exe --build -j $(JOBS) \
	--assert --x-assign unique --x-initial unique -Wno-fatal $(TB_STUCK_POINTS) \
	--top-module $(TB_TOP) --Mdir $(TBS_DIR) -o $(notdir $(TBS_BIN)) \
	-CFLAGS "-O2 $(addprefix -I,$(abspath $(TB_INCLUDES)))" \
	-f $(RTL_F) $(addprefix -f ,$(MACROS_LIST)) $(TB_SOURCES)

TBS_RUN = $(TBS_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
# The runner fills in {sources}, {top}, {cache}, {seed}, {dut} and {args},
# and {dut} with UNIT_DUT once for each module under test that the lists
# name. Those modules start in a random two-state value drawn from the seed,
# and the testbench itself in four states.
UNIT_BUILD = poppy sim --lint-only {sources} --top {top}
UNIT_RUN   = poppy sim --cache {cache} {sources} --top {top} --seed {seed} \
	--two-state=random:{seed} {dut} {args}
UNIT_DUT   = --two-state-module {module}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# A constraint that names nothing is only a warning there, so it fails here.
SYNTH_RUN = gatesyn --run-record $(SYNTH_DIR)/run.json $(TOOLS_DIR)/synth.tcl \
	> $(SYNTH_DIR)/synth.log 2>&1 && ! grep 'SDC-0' $(SYNTH_DIR)/synth.log

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
PNR_EXE := $(shell command -v laypnr)

# ----------------------------------------------------------------------------
# Stuck-at pattern trace
# ----------------------------------------------------------------------------
STUCKAT_TRACE = poppy sim -f dv/stuckat/trace.f --top tb_trace $(if $(filter 3,$(CORES)),-G CORES=3)

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through links,
# so the netlist, the reference and hard-linked stages go one folder below.
EQ_BUDGET_S ?= 2400
EQ_REF = gatesyn ref --top $(TOP) $(addprefix -G ,$(TOP_PARAMETERS)) $(addprefix --lib ,$(MACRO_LIBS)) \
	-o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/findings.txt -f $(RTL_F) \
	> $(EQ_DIR)/ref.log 2>&1

# Keys of the claim for each EQ_REGISTERS
EQ_CLAIM_free   = -e 's|@REGISTERS@|free|' -e 's|@MODE@|settled|' -e 's|@GOLDEN_X@|dont_care|' \
	-e 's|@POLARITY@|same|' -e 's|@CONTROLS@|any|' -e 's|@SUFFIX@||'
EQ_CLAIM_paired = -e 's|@REGISTERS@|paired|' -e 's|@MODE@|strict|' -e 's|@GOLDEN_X@|free|' \
	-e 's|@POLARITY@|either|' -e 's|@CONTROLS@|plain|' -e 's|@SUFFIX@|_paired|'

EQ_JOB = sed -e 's|@TOP@|$(TOP)|' -e 's|@THREADS@|$(EQ_THREADS)|' -e 's|@BUDGET@|$(EQ_BUDGET_S)|' \
	$(EQ_CLAIM_$(EQ_REGISTERS)) \
	-e "s|@LIBS@|$(shell echo $(ASAP7_SLOW) $(MACRO_LIBS) | sed "s/[^ ]*/'&'/g; s/ /, /g")|" \
	$(TOOLS_DIR)/eq_job.yaml.in > $(EQ_DIR)/job.yaml
# A subshell, so that the target's failure branch still reads run.log from
# the worktree.
EQ_RUN = (cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1)

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# Cell models without their specify blocks, so every register starts unknown
# and only the netlist's function is simulated.
GLS_RESET_RUN = poppy sim -nospecify --cache $(GLS_DIR)/cache \
	$(GLS_CELL_MODELS) $(GLS_PACKAGES) $(MACRO_SOURCES) $(GLS_NETLIST) \
	dv/gls/hwd_gls_reset_tb.sv --top hwd_gls_reset_tb --seed 1

# Top harness on the netlist, with the probes read from its registers
GLS_TOP_BUILD = poppy verilate --cc --exe --build -j $(JOBS) \
	--assert --x-assign unique --x-initial unique -Wno-fatal \
	+define+GATE_LEVEL +incdir+$(GLS_TOP_DIR) $(addprefix -G,$(TOP_PARAMETERS)) \
	--top-module $(TB_TOP) --Mdir $(GLS_TOP_DIR) -o $(notdir $(GLS_TOP_BIN)) \
	-CFLAGS "-O2 $(addprefix -I,$(abspath $(TB_INCLUDES)))" \
	$(GLS_CELL_MODELS) $(GLS_PACKAGES) $(MACRO_SOURCES) $(GLS_NETLIST) $(GLS_TOP_SOURCES)

GLS_TOP_RUN = $(GLS_TOP_BIN) {args} +verilator+rand+reset+2 +verilator+seed+{seed}
