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
sim_run = poppy sim $(3) --top $(1) --seed $(2) +seed=$(2) \
	$(if $(strip $(4)),--two-state=random:$(2) $(addprefix --two-state-module ,$(4)))

# $(call sim_compile,TOP,SOURCES): compile and elaborate without a run, exit 1
# on any error
sim_compile = poppy sim $(2) --top $(1) --lint-only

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

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR)
synth_run = gatesyn --top $(1) \
	$(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	$(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	--sdc $(3) --same-polarity --threads $(JOBS) \
	-o $(4)/netlist.v -f $(2)
