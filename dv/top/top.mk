# =============================================================================
# dv/top/top.mk : top-level test runs for make test
# =============================================================================
# dv/top/tests.txt holds one run a line: test name, seed and, optionally, the
# word product to run it on the 384-lane build, the word independent to run
# the cross-feature regression without its bin walk (+walk=0), the word
# withdraw to place its resets at a waiting stream beat, which the source may
# withdraw in the first reset cycle (+withdraw=1), and the word probe to
# switch on the combinational path probe (+comb_probe).
TOP_RUN_LINES := $(shell sed -e 's/\#.*//' dv/top/tests.txt 2> /dev/null \
	| awk 'NF {run = $$1 "-" $$2; for (i = 3; i <= NF; i++) run = run "-" $$i; print run}')
TOP_SIM_RESULTS := $(foreach run,$(TOP_RUN_LINES),$(BUILD_DIR)/top/$(run)/result)

# The cover point summary over every run above counts as one more result
TOP_RUN_LINES += cover_summary
TOP_RESULTS   := $(TOP_SIM_RESULTS) $(BUILD_DIR)/top/cover_summary/result

top_words   = $(subst -, ,$(1))
top_options = $(if $(filter independent,$(call top_words,$(1))),+walk=0) \
	$(if $(filter withdraw,$(call top_words,$(1))),+withdraw=1) \
	$(if $(filter probe,$(call top_words,$(1))),+comb_probe)
top_sources = -f dv/top/$(if $(filter product,$(call top_words,$(1))),files_product.f,files.f) \
	dv/model/sk_model.c +test=$(word 1,$(call top_words,$(1))) $(call top_options,$(1))

$(BUILD_DIR)/top/%/result: FORCE
	@mkdir -p $(@D)
	@$(call sim_run,tb_top,$(word 2,$(call top_words,$*)),$(call top_sources,$*),sk_ldpc_top) \
	  > $(@D)/sim.log 2>&1; echo $$? > $(@D)/exit
	@$(call verdict,$(@D)/sim.log,$(@D)/exit,$(LOG_FAIL_PATTERN)) > $@

$(BUILD_DIR)/top/cover_summary/result: $(TOP_SIM_RESULTS) FORCE
	@mkdir -p $(@D)
	@python3 dv/top/cover_summary.py $(TOP_SIM_RESULTS:result=sim.log) > $(@D)/cover.log 2>&1; \
	  if [[ $$? == 0 ]]; then echo pass; else echo fail; fi > $@
