# =============================================================================
# Makefile : lint, tests, elaboration and implementation flow
# =============================================================================
SHELL := /bin/bash

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
TOP               ?= sk_ldpc_top
BUILDS            := product layout
BUILD_DIR         := build
JOBS              ?= $(shell nproc)

# Tops of lint and elab, each checked on every build
LINT_TOPS ?= $(TOP)
ELAB_TOPS ?= $(TOP)

RAM_MODELS_LIST   := rtl/ram/models.f
RAM_MODELS        := $(shell cat $(RAM_MODELS_LIST))
CHECKERS_LIST     := rtl/chk.f
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_OPTIONS     := rtl/lint/slang.f
SDC               := syn/constraints.sdc

TOP_FOUND := $(shell grep -rlE --include='*.sv' '^\s*module\s+$(TOP)\b' rtl)

include tools/flow.mk
-include dv/checks.mk
-include dv/top/top.mk

.PHONY: all lint lint-verilator lint-slang test test-verilator elab model synth pnr \
	coverage formal mutants checker-faults accuracy clean FORCE
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@command -v verilator > /dev/null || { echo "lint: verilator not found"; exit 1; }
	@set -e; for build in $(BUILDS); do for top in $(LINT_TOPS); do \
	  echo "lint: verilator $$build $$top"; \
	  verilator --lint-only -Wall $(VERILATOR_WAIVERS) --top-module $$top \
	    -f $(RAM_MODELS_LIST) -f rtl/$$build.f -f $(CHECKERS_LIST); \
	done; done

lint-slang:
	@command -v slang > /dev/null || { echo "lint: slang not found"; exit 1; }
	@set -e; for build in $(BUILDS); do for top in $(LINT_TOPS); do \
	  echo "lint: slang $$build $$top"; \
	  slang -q -f $(SLANG_OPTIONS) --top $$top -f $(RAM_MODELS_LIST) -f rtl/$$build.f \
	    -f $(CHECKERS_LIST); \
	done; done

.PHONY: format
format:
	@scripts/format.sh

# -----------------------------------------------------------------------------
# Unit tests and script checks
# -----------------------------------------------------------------------------
# A test is a folder dv/unit/NAME with files.f (paths from the repository
# root), top module tb_NAME, dut.txt naming the modules under test, optional
# *.c DPI sources and optional seeds.txt. Every instance of a module in
# dut.txt starts from register and memory values drawn from the seed, so a
# test without dut.txt fails. A run passes when the simulator exits 0 and the
# log holds "TEST PASSED" and no "TEST FAILED" or error report. Script checks
# come from dv/checks.mk.
UNITS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

seeds_of = $(or $(shell sed -e 's/\#.*//' dv/unit/$(1)/seeds.txt 2> /dev/null),1)
duts_of  = $(strip $(shell sed -e 's/\#.*//' dv/unit/$(1)/dut.txt 2> /dev/null))
unit_sources = -f $(RAM_MODELS_LIST) -f dv/unit/$(1)/files.f $(wildcard dv/unit/$(1)/*.c)

TEST_RESULTS  := $(foreach unit,$(UNITS),$(foreach seed,$(call seeds_of,$(unit)), \
	$(BUILD_DIR)/test/$(unit)/seed$(seed)/result))
CHECK_RESULTS := $(foreach check,$(CHECKS),$(BUILD_DIR)/check/$(check)/result)
VTEST_RESULTS := $(foreach unit,$(UNITS),$(foreach seed,$(call seeds_of,$(unit)), \
	$(BUILD_DIR)/vtest/$(unit)/seed$(seed)/result))

LOG_FAIL_PATTERN := TEST FAILED|$(SIM_ERROR_PATTERN)
VLOG_FAIL_PATTERN := TEST FAILED|^%Error|^%Fatal

# $(call verdict,LOG,EXIT_FILE,FAIL_PATTERN)
verdict = if [[ $$(cat $(2)) == 0 ]] && grep -q '^TEST PASSED' $(1) \
	  && ! grep -qE '$(3)' $(1); then echo pass; else echo fail; fi

$(BUILD_DIR)/test/%/result: FORCE
	@mkdir -p $(@D)
	@$(if $(call duts_of,$(*D)), \
	  $(call sim_run,tb_$(*D),$(patsubst seed%,%,$(*F)),$(call unit_sources,$(*D)),$(call duts_of,$(*D))) \
	    > $(@D)/sim.log 2>&1; echo $$? > $(@D)/exit, \
	  echo "TEST FAILED: dv/unit/$(*D)/dut.txt names no module to start from random state" \
	    > $(@D)/sim.log; echo 1 > $(@D)/exit)
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(LOG_FAIL_PATTERN)) > $@

$(BUILD_DIR)/check/%/result: FORCE
	@mkdir -p $(@D)
	@$(CHECK_CMD_$*) > $(@D)/check.log 2>&1; echo $$? > $(@D)/exit
	@if [[ $$(cat $(@D)/exit) == 0 ]]; then echo pass; else echo fail; fi > $@

# Summary over test folders: a test passes when every run in its folder passed
define summarize
	@known=$$(sed -e 's/\#.*//' dv/known_failures.txt 2> /dev/null | awk 'NF {print $$1}'); \
	passed=0; failed=0; known_failed=0; known_passed=0; \
	for folder in $(1); do \
	  name=$$(basename $$folder); status=pass; \
	  for result in $$folder/result $$folder/seed*/result; do \
	    [[ -f $$result ]] || continue; \
	    [[ $$(cat $$result) == pass ]] || { status=fail; echo "$$name: failed, see $${result%/result}/"; }; \
	  done; \
	  if grep -qxF "$$name" <<< "$$known"; then \
	    if [[ $$status == pass ]]; then known_passed=$$((known_passed + 1)); echo "$$name: listed as known failure, passed"; \
	    else known_failed=$$((known_failed + 1)); fi; \
	  elif [[ $$status == pass ]]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "known failures: $$known_failed failed, $$known_passed passed"; \
	echo "$(2): $$passed passed, $$failed failed"; \
	[[ $$failed == 0 ]]
endef

test: $(TEST_RESULTS) $(CHECK_RESULTS) $(TOP_RESULTS)
	@[[ -n "$(UNITS)$(CHECKS)" ]] || { echo "test: no tests found"; exit 1; }
	@command -v $(SIM_TOOL) > /dev/null || { echo "test: the simulator is not installed"; exit 1; }
	$(call summarize,$(addprefix $(BUILD_DIR)/test/,$(UNITS)) $(addprefix $(BUILD_DIR)/check/,$(CHECKS)) \
	  $(addprefix $(BUILD_DIR)/top/,$(TOP_RUN_LINES)),test)

# The same testbenches built by Verilator, one build per unit. Under make -j
# the build takes no -j of its own, so its compiler jobs share make's job
# slots instead of starting JOBS more on every build at once.
verilator_jobs        = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))
VERILATOR_TB_OPTIONS  = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique $(verilator_jobs)

$(BUILD_DIR)/vtest/%/obj/tb: FORCE
	@mkdir -p $(@D)
	@verilator $(VERILATOR_TB_OPTIONS) --Mdir $(@D) --top-module tb_$* -o tb \
	  $(VERILATOR_WAIVERS) $(call unit_sources,$*) > $(@D)/build.log 2>&1 \
	  || { rm -f $@; echo "test-verilator: $* does not build, see $(@D)/build.log"; }

.SECONDEXPANSION:
$(BUILD_DIR)/vtest/%/result: FORCE | $(BUILD_DIR)/vtest/$$(*D)/obj/tb
	@mkdir -p $(@D)
	@if [[ -x $(BUILD_DIR)/vtest/$(*D)/obj/tb ]]; then \
	  $(BUILD_DIR)/vtest/$(*D)/obj/tb +verilator+seed+$(patsubst seed%,%,$(*F)) \
	    +verilator+rand+reset+2 +seed=$(patsubst seed%,%,$(*F)) > $(@D)/sim.log 2>&1; \
	  echo $$? > $(@D)/exit; \
	else echo 1 > $(@D)/exit; : > $(@D)/sim.log; fi
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(VLOG_FAIL_PATTERN)) > $@

test-verilator: $(VTEST_RESULTS)
	@[[ -n "$(UNITS)" ]] || { echo "test-verilator: no tests found"; exit 1; }
	$(call summarize,$(addprefix $(BUILD_DIR)/vtest/,$(UNITS)),test-verilator)

# -----------------------------------------------------------------------------
# Elaboration by synthesis
# -----------------------------------------------------------------------------
elab:
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "elab: synthesis is not installed"; exit 1; }
	@[[ -n "$(ELAB_TOPS)" ]] || { echo "elab: ELAB_TOPS is empty"; exit 1; }
	@set -e; for build in $(BUILDS); do for top in $(ELAB_TOPS); do \
	  echo "elab: $$build $$top"; \
	  $(call elab_run,$$top,rtl/$$build.f,$(RAM_MODELS)); \
	done; done

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
MODELS := $(wildcard model/*.m)

model:
	@[[ -n "$(MODELS)" ]] || { echo "model: no models in model/"; exit 1; }
	@command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }
	@set -e; mkdir -p $(BUILD_DIR)/model; for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD_DIR)/model/$$name.c $$source; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD_DIR)/model/$$name $(BUILD_DIR)/model/$$name.c -lpthread; \
	  $(BUILD_DIR)/model/$$name > $(BUILD_DIR)/model/$$name.log 2>&1 \
	    || { tail -40 $(BUILD_DIR)/model/$$name.log; exit 1; }; \
	  tail -5 $(BUILD_DIR)/model/$$name.log; \
	done

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------
# $(call timed,TARGET,STEP,COMMAND,LOG): run and log one step, and report its
# wall-clock time
timed = start=$$(date +%s); ( $(3) ) > $(4) 2>&1; status=$$?; \
	echo "$(1): $(2) $$(( $$(date +%s) - start )) s, exit $$status, log $(4)"; [[ $$status == 0 ]]

# The product build (384 lanes) of $(TOP), then its slow-corner timing with
# ideal clocks by syn/synth_timing.tcl.
synth:
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "synth: synthesis is not installed"; exit 1; }
	@command -v $(PNR_TOOL) > /dev/null || { echo "synth: the router is not installed"; exit 1; }
	@[[ -n "$(TOP_FOUND)" ]] || { echo "synth: top $(TOP) not found in rtl/"; exit 1; }
	@rm -rf $(BUILD_DIR)/synth && mkdir -p $(BUILD_DIR)/synth
	@$(call timed,synth,synthesis,$(call synth_run,$(TOP),rtl/product.f,$(SDC),$(BUILD_DIR)/synth),$(BUILD_DIR)/synth/synth.log); \
	  status=$$?; grep -E '$(SYNTH_SUMMARY_PATTERN)' $(BUILD_DIR)/synth/synth.log; [[ $$status == 0 ]]
	@$(call timed,synth,timing,$(call pnr_tcl_run,syn/synth_timing.tcl,$(TOP),$(BUILD_DIR)/synth/netlist.v,$(SDC)),$(BUILD_DIR)/synth/timing.log); \
	  status=$$?; grep '^timing:' $(BUILD_DIR)/synth/timing.log; [[ $$status == 0 ]]

# The layout build (32 lanes) of $(TOP): synthesis, the OpenROAD flow on the
# router from syn/config.mk, the sign-off figures of syn/signoff.tcl (routed
# nets, route DRC, setup and hold slack at both corners, paths from input to
# output ports), then equivalence of the routed netlist to the RTL. Each step prints its wall-clock time.
PNR_DIR     := $(BUILD_DIR)/pnr/$(TOP)
PNR_CONFIG  := syn/config.mk
PNR_SIGNOFF := syn/signoff.tcl
PNR_RESULTS  = $(PNR_DIR)/flow/results/asap7/$(TOP)/base

pnr:
	@command -v $(SYNTH_TOOL) > /dev/null || { echo "pnr: synthesis is not installed"; exit 1; }
	@command -v $(PNR_TOOL) > /dev/null || { echo "pnr: the router is not installed"; exit 1; }
	@command -v $(EQUIV_TOOL) > /dev/null || { echo "pnr: equivalence is not installed"; exit 1; }
	@[[ -f $(FLOW_HOME)/Makefile ]] || { echo "pnr: no OpenROAD flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@[[ -n "$(TOP_FOUND)" ]] || { echo "pnr: top $(TOP) not found in rtl/"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/equiv/in
	@$(call timed,pnr,synthesis,$(call pnr_synth_run,$(TOP),rtl/layout.f,$(SDC),$(PNR_DIR)/synth,$(PNR_DIR)/equiv/in/stages),$(PNR_DIR)/synth/synth.log)
	@$(call timed,pnr,layout,$(call pnr_flow_run,$(PNR_CONFIG),$(PNR_DIR)/synth/netlist.v,$(PNR_DIR)/flow,$(TOP)),$(PNR_DIR)/flow.log)
	@$(call timed,pnr,sign-off,$(call pnr_script_run,$(PNR_CONFIG),$(PNR_DIR)/synth/netlist.v,$(PNR_DIR)/flow,$(TOP),$(PNR_SIGNOFF),signoff),$(PNR_DIR)/signoff.log); \
	  status=$$?; grep '^signoff:' $(PNR_DIR)/signoff.log; [[ $$status == 0 ]]
	@cp $(PNR_RESULTS)/6_final_logic.v $(PNR_DIR)/equiv/in/netlist.v
	@$(call timed,pnr,reference,$(call equiv_ref_run,$(TOP),rtl/layout.f,$(abspath $(PNR_DIR)/equiv)),$(PNR_DIR)/equiv/ref.log)
	@$(call timed,pnr,equivalence,$(call equiv_run,$(TOP),$(abspath $(PNR_DIR)/equiv)),$(PNR_DIR)/equiv/run.log); \
	  status=$$?; tail -3 $(PNR_DIR)/equiv/run.log; [[ $$status == 0 ]]

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The smoke test on the synthesized netlist of make pnr, from unknown register
# values, with the RAM models and without bound checkers. The testbench also
# requires every control output known from the first cycle after reset.
GATE_NETLIST := $(PNR_DIR)/synth/netlist.v
GATE_DIR     := $(BUILD_DIR)/gatesim

.PHONY: gatesim
gatesim:
	@[[ -f $(GATE_NETLIST) ]] || { echo "gatesim: $(GATE_NETLIST) not found, run make pnr first"; exit 1; }
	@mkdir -p $(GATE_DIR); $(call timed,gatesim,smoke_bg2 seed 1,$(call gate_sim_run,tb_top,1,$(GATE_NETLIST),-f dv/top/files_gate.f dv/model/sk_model.c +test=smoke_bg2),$(GATE_DIR)/sim.log); \
	  status=$$?; grep -E 'ERROR|TEST|records,' $(GATE_DIR)/sim.log | head -20; \
	  [[ $$status == 0 ]] && grep -q '^TEST PASSED' $(GATE_DIR)/sim.log && ! grep -qE '$(LOG_FAIL_PATTERN)' $(GATE_DIR)/sim.log

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Every formal/NAME.sby runs in $(BUILD_DIR)/formal/NAME. Only a proof that
# passes counts, so a failed or undecided one fails the target.
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))

$(FORMAL_DIR)/%/result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@cd formal && sby -f -d $(abspath $(FORMAL_DIR))/$* $*.sby > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	  if [[ $$? == 0 ]]; then echo pass; else echo fail; fi > $(abspath $(FORMAL_DIR))/$*.result
	@mv $(FORMAL_DIR)/$*.result $@
	@echo "formal: $* $$(grep -o 'DONE (.*' $(FORMAL_DIR)/$*.log | tail -1)"

formal: $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(proof)/result)
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@[[ -n "$(FORMAL_PROOFS)" ]] || { echo "formal: no proofs in formal/"; exit 1; }
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  [[ $$(cat $(FORMAL_DIR)/$$proof/result) == pass ]] \
	    || { echo "formal: $$proof did not pass, see $(FORMAL_DIR)/$$proof/"; failed=1; }; \
	done; [[ $$failed == 0 ]]

# -----------------------------------------------------------------------------
# Mutation runs
# -----------------------------------------------------------------------------
# Every row of dv/mutants.tsv whose test is listed in dv/mutants_enabled.txt
# (MUTANT_IDS picks rows by id) is a target of its own, run by
# scripts/mutants.py in its own copy of the tree, so make -j spreads the rows
# over the job slots and each row holds one. So does the equivalence proof of
# each picked row proved equivalent. The report then fails a row that
# survives, does not build, lost its line or left no outcome, unless
# dv/mutants_waivers.txt lists the survivor, and a proof that did not pass.
# The compile rules below tell a build error from a kill.
MUTANT_IDS     ?=
MUTANT_DIR     := $(BUILD_DIR)/mutants
MUTANT_ROWS    := $(shell python3 scripts/mutants.py list $(MUTANT_IDS))
MUTANT_PROOFS  := $(if $(MUTANT_ROWS),$(shell python3 scripts/mutants.py proved $(MUTANT_ROWS)))
MUTANT_RESULTS := $(foreach proof,$(MUTANT_PROOFS),$(MUTANT_DIR)/$(proof).proof) \
	$(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/$(row).status)

$(BUILD_DIR)/compile/unit/%/result: FORCE
	@mkdir -p $(@D)
	@$(call sim_compile,tb_$*,$(call unit_sources,$*)) > $(@D)/compile.log 2>&1; \
	  if [[ $$? == 0 ]]; then echo pass; else echo fail; fi > $@

$(BUILD_DIR)/compile/top/%/result: FORCE
	@mkdir -p $(@D)
	@$(call sim_compile,tb_top,$(call top_sources,$*)) > $(@D)/compile.log 2>&1; \
	  if [[ $$? == 0 ]]; then echo pass; else echo fail; fi > $@

$(MUTANT_DIR)/%.status: FORCE
	@mkdir -p $(@D)
	@python3 scripts/mutants.py row --build $(BUILD_DIR) $*

$(MUTANT_DIR)/%.proof: FORCE
	@mkdir -p $(@D)
	@formal/mutants/run.sh $* > $(MUTANT_DIR)/$*.proof.log 2>&1; \
	  if [[ $$? == 0 ]]; then echo pass; else echo fail; fi > $@

mutants: $(MUTANT_RESULTS)
	@command -v $(SIM_TOOL) > /dev/null || { echo "mutants: the simulator is not installed"; exit 1; }
	@[[ -n "$(MUTANT_ROWS)" ]] || { echo "mutants: no rows picked"; exit 1; }
	@python3 scripts/mutants.py selftest
	@python3 scripts/mutants.py report --proofs --build $(BUILD_DIR) $(MUTANT_IDS)

# Each row of dv/checker_faults.tsv plants a one-line fault in its own copy of
# the tree and runs its test there, which must fail and name the row's
# assertion. Rows are targets of their own, as the mutant rows are. A row that
# does not fire or left no outcome, a row whose assertion belongs to no
# checker listed in scripts/checker_faults.py, or an assertion that no row
# targets in a checker listed there as fully covered, fails the target.
CHECKER_FAULT_IDS     ?=
CHECKER_FAULT_DIR     := $(BUILD_DIR)/checker_faults
CHECKER_FAULT_ROWS    := $(or $(CHECKER_FAULT_IDS),$(shell awk -F'\t' \
	'!/^\#/ && NF && $$1 != "id" {print $$1}' dv/checker_faults.tsv))
CHECKER_FAULT_RESULTS := $(foreach row,$(CHECKER_FAULT_ROWS),$(CHECKER_FAULT_DIR)/$(row).status)

$(CHECKER_FAULT_DIR)/%.status: FORCE
	@mkdir -p $(@D)
	@python3 scripts/checker_faults.py --row --build $(BUILD_DIR) $*

checker-faults: $(CHECKER_FAULT_RESULTS)
	@command -v $(SIM_TOOL) > /dev/null || { echo "checker-faults: the simulator is not installed"; exit 1; }
	@python3 scripts/checker_faults.py --report --build $(BUILD_DIR) $(CHECKER_FAULT_IDS)

# -----------------------------------------------------------------------------
# Accuracy (outside CI)
# -----------------------------------------------------------------------------
# The bit-true model against floating-point offset min-sum at 10% BLER. A
# script that fails, a missing gap line or a gap over the requirement's limit
# fails the target. The mean decode cycles of both early-termination modes are
# a measurement with no target, but a report without them fails as well.
ACCURACY_DIR     := $(BUILD_DIR)/accuracy
ACCURACY_GAP_MAX := 0.3

accuracy:
	@mkdir -p $(ACCURACY_DIR)
	@python3 dv/tests/cases/accuracy.py --build-dir $(ACCURACY_DIR) 2>&1 | tee $(ACCURACY_DIR)/report.txt; \
	  status=$${PIPESTATUS[0]}; \
	  gap=$$(awk '$$1 == "gap" && NF == 2 {print $$2}' $(ACCURACY_DIR)/report.txt | tail -1); \
	  if [[ $$status != 0 ]]; then echo "accuracy: the measurement failed, exit $$status"; exit 1; fi; \
	  if [[ -z "$$gap" ]]; then echo "accuracy: no gap line in $(ACCURACY_DIR)/report.txt"; exit 1; fi; \
	  awk -v gap="$$gap" -v limit=$(ACCURACY_GAP_MAX) 'BEGIN {exit !(gap + 0 == gap && gap <= limit)}' \
	    || { echo "accuracy: gap $$gap dB over $(ACCURACY_GAP_MAX) dB"; exit 1; }; \
	  for mode in 0 1; do \
	    cycles=$$(awk -v mode=$$mode '$$1 == "et_layer" && $$2 == mode && NF == 5 {print $$3}' \
	      $(ACCURACY_DIR)/report.txt | tail -1); \
	    awk -v cycles="$$cycles" 'BEGIN {exit !(cycles != "" && cycles + 0 == cycles && cycles > 0)}' \
	      || { echo "accuracy: no mean decode cycles of et_layer $$mode in $(ACCURACY_DIR)/report.txt"; exit 1; }; \
	    echo "accuracy: et_layer $$mode, $$cycles mean decode cycles at 10% BLER, no target"; \
	  done; \
	  echo "accuracy: gap $$gap dB, at most $(ACCURACY_GAP_MAX) dB"

# -----------------------------------------------------------------------------
# Soak (outside CI)
# -----------------------------------------------------------------------------
# The cross-feature regression on seeds of its own with longer runs, each
# seed a run of its own, every job drawing every feature on its own
# (SOAK_WALK 0). Every seed is reported, then one line of passed and failed
# seeds and of the required bins that the seeds reached together.
# SOAK_SEEDS, SOAK_JOBS and SOAK_WALK may be given on the command line.
SOAK_FIRST_SEED ?= 1001
SOAK_SEED_COUNT ?= 50
SOAK_SEEDS      ?= $(shell seq $(SOAK_FIRST_SEED) $$(( $(SOAK_FIRST_SEED) + $(SOAK_SEED_COUNT) - 1 )))
SOAK_JOBS       ?= 300
SOAK_WALK       ?= 0
SOAK_CYCLES     := $(shell echo $$(( $(SOAK_JOBS) * 6000 + 1000000 )))
SOAK_DIR        := $(BUILD_DIR)/soak
SOAK_RESULTS     = $(foreach seed,$(SOAK_SEEDS),$(SOAK_DIR)/xfeat_random-$(seed)/result)
SOAK_COVER_TAG  := $(if $(filter 0,$(SOAK_WALK)),COVER_INDEPENDENT,COVER)

$(SOAK_DIR)/xfeat_random-%/result: FORCE
	@mkdir -p $(@D)
	@$(call sim_run,tb_top,$*,-f dv/top/files.f dv/model/sk_model.c +test=xfeat_random \
	  +jobs=$(SOAK_JOBS) +walk=$(SOAK_WALK) +max_cycles=$(SOAK_CYCLES),sk_ldpc_top) \
	  > $(@D)/sim.log 2>&1; echo $$? > $(@D)/exit
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(LOG_FAIL_PATTERN)) > $@
	@echo "soak: seed $* $$(cat $@)"

.PHONY: soak
soak: $(SOAK_RESULTS)
	@passed=0; failed=0; for result in $(SOAK_RESULTS); do \
	  if [[ $$(cat $$result) == pass ]]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "soak: failed, see $${result%/result}/"; fi; \
	done; \
	bins=$$(cat $(SOAK_RESULTS:result=sim.log) | awk -v tag=$(SOAK_COVER_TAG) \
	  '$$1 == tag && NF == 3 {hits[$$2] += $$3} \
	  END {for (b in hits) {kind = b ~ /^xfe_/ ? "event" : b ~ /^xft_/ ? "trace" : "job"; all[kind]++; \
	  if (hits[b] > 0) hit[kind]++} \
	  printf "job bins %d of %d, event bins %d of %d, trace bins %d of %d", hit["job"], all["job"], \
	  hit["event"], all["event"], hit["trace"], all["trace"]}'); \
	mode="$(if $(filter 0,$(SOAK_WALK)),independent draws,walk)"; \
	echo "soak: $$passed passed, $$failed failed of $(words $(SOAK_SEEDS)) seeds, $(SOAK_JOBS) jobs each, $$mode reached $$bins"; \
	[[ $$failed == 0 ]]

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Line and branch coverage of Verilator builds: every unit test on each of its
# seeds and every run of dv/top/tests.txt (test name, seed and optionally the
# words product and independent), merged and then gated per RTL file by
# scripts/coverage_report.py against dv/coverage_exclusions.txt. A run that
# fails, or a gated file with logic that no test reaches, fails the target.
COVERAGE_DIR        := $(BUILD_DIR)/coverage
COVERAGE_GATE       := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_OPTIONS    := --coverage-line --coverage-user
COVERAGE_RUN_LIMIT  := 3600

# The decoder-core testbench compiles to one initial process of over 200,000
# lines of C++, which the compiler takes more than half an hour over at its
# default -Os. Unoptimized it builds in about 3 minutes and runs about four
# times slower, which the line and branch counts do not depend on.
COVERAGE_UNOPTIMIZED := dec_core
coverage_unit_make = $(if $(filter $(1),$(COVERAGE_UNOPTIMIZED)), \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

# Runs of the 384-lane build are left out: their coverage build takes over half
# an hour to compile, and the layout runs reach the same RTL lines.
coverage_top_runs := $(shell sed -e 's/\#.*//' dv/top/tests.txt 2> /dev/null \
	| awk 'NF {run = $$1 "-" $$2; product = 0; \
	  for (i = 3; i <= NF; i++) {run = run "-" $$i; if ($$i == "product") product = 1} \
	  if (!product) print run}')
coverage_top_build = $(if $(filter %-product,$(1)),product,layout)
coverage_top_files = -f dv/top/$(if $(filter product,$(1)),files_product.f,files.f) \
	$(wildcard dv/model/*.c)

COVERAGE_RESULTS := \
	$(foreach unit,$(UNITS),$(foreach seed,$(call seeds_of,$(unit)), \
	  $(COVERAGE_DIR)/unit/$(unit)/seed$(seed)/result)) \
	$(foreach run,$(coverage_top_runs),$(COVERAGE_DIR)/top/$(run)/result)

$(COVERAGE_DIR)/unit/%/obj/tb: FORCE
	@mkdir -p $(@D)
	@verilator $(VERILATOR_TB_OPTIONS) $(COVERAGE_OPTIONS) $(call coverage_unit_make,$*) \
	  --Mdir $(@D) --top-module tb_$* -o tb \
	  $(VERILATOR_WAIVERS) $(call unit_sources,$*) > $(@D)/build.log 2>&1 \
	  || { rm -f $@; echo "coverage: $* does not build, see $(@D)/build.log"; }

$(COVERAGE_DIR)/top-%/obj/tb: FORCE
	@mkdir -p $(@D)
	@verilator $(VERILATOR_TB_OPTIONS) $(COVERAGE_OPTIONS) --Mdir $(@D) --top-module tb_top -o tb \
	  $(VERILATOR_WAIVERS) -f $(RAM_MODELS_LIST) $(call coverage_top_files,$*) > $(@D)/build.log 2>&1 \
	  || { rm -f $@; echo "coverage: top-level testbench ($*) does not build, see $(@D)/build.log"; }

# $(call coverage_run,BINARY,SEED,PLUSARGS,RUN_DIR)
coverage_run = rm -f $(4)/coverage.dat; \
	if [[ -x $(1) ]]; then \
	  timeout $(COVERAGE_RUN_LIMIT) $(1) +verilator+seed+$(2) +verilator+rand+reset+2 +seed=$(2) $(3) \
	    +verilator+coverage+file+$(4)/coverage.dat > $(4)/sim.log 2>&1; \
	  echo $$? > $(4)/exit; \
	else echo 1 > $(4)/exit; echo "TEST FAILED: no build" > $(4)/sim.log; fi

$(COVERAGE_DIR)/unit/%/result: FORCE | $(COVERAGE_DIR)/unit/$$(*D)/obj/tb
	@mkdir -p $(@D)
	@$(call coverage_run,$(COVERAGE_DIR)/unit/$(*D)/obj/tb,$(patsubst seed%,%,$(*F)),,$(@D))
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(VLOG_FAIL_PATTERN)) > $@

$(COVERAGE_DIR)/top/%/result: FORCE | $(COVERAGE_DIR)/top-$$(call coverage_top_build,$$*)/obj/tb
	@mkdir -p $(@D)
	@$(call coverage_run,$(COVERAGE_DIR)/top-$(call coverage_top_build,$*)/obj/tb,$(strip \
	  $(word 2,$(subst -, ,$*))),+test=$(word 1,$(subst -, ,$*)) $(call top_options,$*),$(@D))
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(VLOG_FAIL_PATTERN)) > $@

coverage: $(COVERAGE_RESULTS)
	@[[ -n "$(COVERAGE_RESULTS)" ]] || { echo "coverage: no tests found"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@failed=0; data=(); \
	for result in $(COVERAGE_RESULTS); do \
	  name=$${result#$(COVERAGE_DIR)/*/}; name=$${name%%/*}; \
	  if [[ $$(cat $$result) != pass ]]; then \
	    if grep -q "^verilator:$$name " dv/known_failures.txt; then \
	      echo "coverage: run failed, listed as known failure, see $${result%/result}/"; \
	    else echo "coverage: run failed, see $${result%/result}/"; failed=1; fi; \
	  fi; \
	  [[ -f $${result%/result}/coverage.dat ]] && data+=($${result%/result}/coverage.dat); \
	done; \
	[[ $${#data[@]} -gt 0 ]] || { echo "coverage: no coverage data"; exit 1; }; \
	verilator_coverage -write $(COVERAGE_DIR)/merged.dat "$${data[@]}" > /dev/null || exit 1; \
	verilator_coverage -write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat > /dev/null || exit 1; \
	python3 scripts/coverage_report.py --exclusions $(COVERAGE_EXCLUSIONS) --gate $(COVERAGE_GATE) \
	  $(COVERAGE_DIR)/merged.dat \
	  | tee $(COVERAGE_DIR)/report.txt; \
	[[ $${PIPESTATUS[0]} == 0 && $$failed == 0 ]]

clean:
	rm -rf $(BUILD_DIR)

FORCE:
