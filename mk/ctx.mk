CTX_BUILD := $(BUILD)/ctx

LINT_FILES_CTX := \
	rtl/ctx/tvn_ctx_arbiter.sv \
	rtl/ctx/tvn_ctx_tracker.sv \
	rtl/ctx/tvn_ctx.sv \
	rtl/ctx/tvn_ctx_checker.sv \
	rtl/ctx/tvn_ctx_tracker_checker.sv \
	rtl/ctx/tvn_ctx_bind.sv

CTX_SIM_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_start_if.sv \
	rtl/common/tvn_outcome_if.sv \
	rtl/common/tvn_read_alloc_if.sv \
	rtl/common/tvn_read_lookup_if.sv \
	rtl/common/tvn_commit_if.sv \
	rtl/common/tvn_committed_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_accept_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_event_if.sv \
	rtl/common/tvn_stats_if.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_fifo_checker.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	rtl/common/tvn_regfile_macro.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv) \
	$(LINT_FILES_CTX) \
	dv/ctx/tb_ctx.sv

CTX_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	-Idv/tb --top-module tb_ctx

# Z = 512 gives a guard of exactly five budget units and runs the maximum
# budget, which takes 4.2 million cycles; the Z = 64 seeds skip it
CTX_SEEDS := 1 2 3

TESTS += ctx_unit
TEST_BUILDS += $(CTX_BUILD)/z64/tb_ctx $(CTX_BUILD)/z512/tb_ctx

.PHONY: test-ctx_unit test-ctx_unit_z64

$(CTX_BUILD)/z%/tb_ctx: $(CTX_SIM_FILES)
	@mkdir -p $(@D)
	@$(CTX_VERILATOR) --Mdir $(@D) -GZ=$* -o tb_ctx $(CTX_SIM_FILES) >$(@D)/build.log 2>&1 \
		|| (tail -n 20 $(@D)/build.log; exit 1)

# short seeds at Z = 64, up to the first that fails
define ctx_short
	@rm -f $(CTX_BUILD)/$(1)
	@for s in $(CTX_SEEDS); do \
		$(CTX_BUILD)/z64/tb_ctx +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s +short \
			| tee $(CTX_BUILD)/$(1).last; \
		cat $(CTX_BUILD)/$(1).last >>$(CTX_BUILD)/$(1); \
		grep -q "ctx_unit: PASS" $(CTX_BUILD)/$(1).last || exit 1; \
	done
endef

# passing runs against the expected count
define ctx_tally
	@passes=$$(grep -c "ctx_unit: PASS" $(CTX_BUILD)/$(1)); \
	 runs=$$(grep -c "ctx_unit: Z" $(CTX_BUILD)/$(1)); \
	 echo "ctx_unit: $$passes of $$runs runs passed"; \
	 [ "$$runs" -eq $(2) ] && [ "$$passes" -eq $(2) ]
endef

test-ctx_unit_z64: $(CTX_BUILD)/z64/tb_ctx
	$(call ctx_short,run_z64.log)
	$(call ctx_tally,run_z64.log,$(words $(CTX_SEEDS)))

test-ctx_unit: $(CTX_BUILD)/z64/tb_ctx $(CTX_BUILD)/z512/tb_ctx
	$(call ctx_short,run.log)
	@$(CTX_BUILD)/z512/tb_ctx +verilator+rand+reset+2 +verilator+seed+7 +seed=7 \
		| tee -a $(CTX_BUILD)/run.log
	$(call ctx_tally,run.log,$(words $(CTX_SEEDS) 7))
