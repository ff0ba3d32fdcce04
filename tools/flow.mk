# =============================================================================
# tools/flow.mk : commands of the simulator, synthesis, router, equivalence
# =============================================================================
# Included by the Makefile, which speaks only of the steps. Every command that
# names one of these tools lives here.

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
SIM_TOOL   := poppy
SYNTH_TOOL := gatesyn
PNR_TOOL   := laypnr
EQUIV_TOOL := eqcheck

# Lines of a simulator log that report $error, $fatal or a failed assertion
SIM_ERROR_PATTERN := ^(ERROR|FATAL):

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# $(call sim_run,TOP,SEED,SOURCES,DUT_MODULES): compile and run in one step,
# exit 1 on $error, $fatal or a failed assertion. Every instance of the DUT
# modules, with all below it, runs in two states and starts from register and
# memory values drawn from the seed, so a design that relies on initial values
# fails on some seed. The testbench itself stays in four states.
sim_run = poppy sim $(3) --top $(1) --seed $(2) +seed=$(2) $(sim_threads) \
	$(if $(strip $(4)),--two-state=random:$(2) $(addprefix --two-state-module ,$(4)))

# $(call sim_compile,TOP,SOURCES): compile and elaborate without a run, exit 1
# on any error
sim_compile = poppy sim $(2) --top $(1) --lint-only $(sim_threads)

# Under make -j every simulation holds one job slot, so it builds and runs on
# one thread instead of one a core. SIM_THREADS on the command line sets the
# count in either case.
SIM_THREADS ?=
sim_threads = $(if $(or $(SIM_THREADS),$(findstring jobserver-auth,$(MAKEFLAGS))), \
	--threads $(or $(SIM_THREADS),1) --build-threads $(or $(SIM_THREADS),1))

# -----------------------------------------------------------------------------
# Gate-level simulation (gatesim)
# -----------------------------------------------------------------------------
# The kit's cell models with their specify blocks off, so the netlist runs in
# zero delay and in four states, every register and RAM word starting unknown.
# SK_GATE_LEVEL leaves out the testbench's probes of RTL-only signals.
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# $(call gate_sim_run,TOP,SEED,NETLIST,SOURCES)
gate_sim_run = poppy sim --timescale 1ns/1ps -nospecify +define+SK_GATE_LEVEL \
	$(GATE_CELL_MODELS) $(3) $(4) --top $(1) --seed $(2) +seed=$(2)

# -----------------------------------------------------------------------------
# Synthesis lint (elab)
# -----------------------------------------------------------------------------
# $(call elab_run,TOP,FILE_LIST,MODEL_FILES): the macro models are read as
# trusted library cells and not judged
elab_run = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(3)) -f $(2)

# -----------------------------------------------------------------------------
# Synthesis of the product build (synth)
# -----------------------------------------------------------------------------
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner, RVT. The first library sets the time unit (ps), so the macro
# libraries, in ns, come last.
SYNTH_CELL_GROUPS := AO INVBUF OA SIMPLE SEQ
SYNTH_CELL_LIBS    = $(foreach group,$(SYNTH_CELL_GROUPS), \
	$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS   = $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib)
SYNTH_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Lines of the synthesis log with the cell count, the timing estimate and the
# latest path
SYNTH_SUMMARY_PATTERN := ^Note: \[FLOW-04[046]\]

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR)
synth_run = gatesyn --top $(1) \
	$(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	$(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	--sdc $(3) --same-polarity --threads $(JOBS) \
	-o $(4)/netlist.v -f $(2)

# -----------------------------------------------------------------------------
# Layout build (pnr)
# -----------------------------------------------------------------------------
PNR_EXE := $(shell command -v laypnr)

# $(call pnr_synth_run,TOP,FILE_LIST,SDC,OUT_DIR,STAGES_DIR): synthesis of the
# layout build, keeping the stage hints that the equivalence check reads
pnr_synth_run = $(call synth_run,$(1),$(2),$(3),$(4)) --stages $(5)

# $(call pnr_flow_run,CONFIG,NETLIST,WORK_DIR,TOP,TARGETS): the stock
# OpenROAD-flow-scripts on the router, from the synthesized netlist
pnr_flow_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(1)) OPENROAD_EXE=$(PNR_EXE) \
	SYNTH_NETLIST_FILES=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
	PNR_TOP=$(4) NUM_CORES=$(JOBS) $(5)

# $(call pnr_script_run,CONFIG,NETLIST,WORK_DIR,TOP,SCRIPT,LOG_STEM): an
# OpenROAD script on the flow's results, with the flow's variables
pnr_script_run = $(call pnr_flow_run,$(1),$(2),$(3),$(4), \
	run RUN_SCRIPT=$(abspath $(5)) RUN_LOG_NAME_STEM=$(6))

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist (pnr)
# -----------------------------------------------------------------------------
# The check runs in DIR and reads its inputs from DIR/in: the reference
# written from the RTL (macros as boxes from their Liberty files), the routed
# netlist without fill and tap cells, and the synthesis stage hints.
EQUIV_CELL_LIBS = $(foreach group,$(SYNTH_CELL_GROUPS), \
	$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
EQUIV_WALL_S   := 3600

# $(call equiv_ref_run,TOP,FILE_LIST,DIR)
equiv_ref_run = gatesyn ref --top $(1) $(addprefix --lib ,$(EQUIV_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	--findings $(3)/in/ref.findings -o $(3)/in/ref.v -f $(2)

# $(call equiv_run,TOP,DIR): DIR/in holds ref.v, ref.v.boxes, netlist.v and stages/
equiv_run = cd $(2) && { \
	echo "input_paths:"; \
	echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	echo "verilog_design1_top: '$(1)'"; \
	echo "verilog_design2_top: '$(1)'"; \
	echo "liberty_files: [$(subst $(flow_space),$(flow_comma)$(flow_space),$(strip \
	  $(foreach lib,$(EQUIV_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)')))]"; \
	echo "mode: replace"; \
	echo "golden_x: free"; \
	echo "coarse_cells: true"; \
	echo "clock: ['clk']"; \
	echo "hints: ['in/stages']"; \
	echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	echo "report_json: report.json"; \
	echo "log_file: equiv.log"; \
	} > job.yaml && eqcheck --config job.yaml

flow_comma := ,
flow_empty :=
flow_space := $(flow_empty) $(flow_empty)

# $(call pnr_tcl_run,SCRIPT,TOP,NETLIST,SDC): an OpenROAD script on the router
# with the slow-corner libraries of synthesis, outside the flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
pnr_tcl_run = DESIGN_NAME=$(2) NETLIST=$(abspath $(3)) SDC_FILE=$(abspath $(4)) \
	PLATFORM_DIR=$(ASAP7_DIR) TECH_LEF=$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	SC_LEF=$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	ADDITIONAL_LEFS="$(wildcard $(ASAP7_DIR)/lef/fakeram*.lef $(ASAP7_DIR)/lef/fakeregfile*.lef)" \
	LIB_FILES="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" DONT_USE_CELLS="$(SYNTH_DONT_USE)" \
	$(PNR_EXE) -exit $(abspath $(1))
