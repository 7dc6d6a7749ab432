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
	rtl/common/tvn_start_if.sv \
	rtl/common/tvn_outcome_if.sv \
	rtl/common/tvn_read_alloc_if.sv \
	rtl/common/tvn_read_lookup_if.sv \
	rtl/common/tvn_commit_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_event_if.sv \
	rtl/common/tvn_stats_if.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_fifo_checker.sv \
	$(LINT_FILES_CTX) \
	dv/ctx/tb_ctx.sv

CTX_VERILATOR := verilator --binary --timing --assert -j 0 -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Idv/tb --top-module tb_ctx

# Z = 512 gives a guard of exactly five budget units and runs the maximum
# budget, which takes 4.2 million cycles; the Z = 64 seeds skip it
CTX_SEEDS := 1 2 3

TESTS += ctx_unit

.PHONY: test-ctx_unit

test-ctx_unit:
	@mkdir -p $(CTX_BUILD)/z64 $(CTX_BUILD)/z512
	@$(CTX_VERILATOR) --Mdir $(CTX_BUILD)/z64 -GZ=64 -o tb_ctx $(CTX_SIM_FILES) \
		>$(CTX_BUILD)/z64/build.log 2>&1 & small=$$!; \
	 $(CTX_VERILATOR) --Mdir $(CTX_BUILD)/z512 -GZ=512 -o tb_ctx $(CTX_SIM_FILES) \
		>$(CTX_BUILD)/z512/build.log 2>&1 & large=$$!; \
	 status=0; \
	 wait $$small || { tail -n 20 $(CTX_BUILD)/z64/build.log; status=1; }; \
	 wait $$large || { tail -n 20 $(CTX_BUILD)/z512/build.log; status=1; }; \
	 exit $$status
	@rm -f $(CTX_BUILD)/run.log
	@for s in $(CTX_SEEDS); do \
		$(CTX_BUILD)/z64/tb_ctx +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s +short \
			| tee -a $(CTX_BUILD)/run.log; \
	done
	@$(CTX_BUILD)/z512/tb_ctx +verilator+rand+reset+2 +verilator+seed+7 +seed=7 \
		| tee -a $(CTX_BUILD)/run.log
	@passes=$$(grep -c "ctx_unit: PASS" $(CTX_BUILD)/run.log); \
	 runs=$$(grep -c "ctx_unit: Z" $(CTX_BUILD)/run.log); \
	 echo "ctx_unit: $$passes of $$runs runs passed"; \
	 [ "$$runs" -eq 4 ] && [ "$$passes" -eq 4 ]
