STATS_BUILD := $(BUILD)/stats

LINT_FILES_STATS := \
	rtl/stats/tvn_stats_group.sv \
	rtl/stats/tvn_stats.sv \
	rtl/stats/tvn_stats_checker.sv \
	rtl/stats/tvn_stats_group_checker.sv \
	rtl/stats/tvn_stats_bind.sv

STATS_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_stats_if.sv \
	rtl/common/tvn_table_if.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

STATS_SIM_FILES := \
	$(STATS_COMMON_FILES) \
	$(LINT_FILES_STATS) \
	dv/stats/tb_stats.sv

STATS_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Idv/tb --top-module tb_stats

# the product width, and 14-bit counters that saturate within the run
STATS_WIDTHS := 32 14
STATS_SEEDS := 1 2

TESTS += stats_unit

.PHONY: test-stats_unit lint-stats elab-stats

$(STATS_BUILD)/w%/tb_stats: $(STATS_SIM_FILES)
	@mkdir -p $(@D)
	@$(STATS_VERILATOR) --Mdir $(@D) -GCounterWidth=$* -o tb_stats \
		$(STATS_SIM_FILES) >$(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

STATS_BINARIES = $(foreach w,$(STATS_WIDTHS),$(STATS_BUILD)/w$(w)/tb_stats)
TEST_BUILDS += $(STATS_BINARIES)

test-stats_unit: $(STATS_BINARIES)
	@rm -f $(STATS_BUILD)/run.log
	@for w in $(STATS_WIDTHS); do for s in $(STATS_SEEDS); do \
		$(STATS_BUILD)/w$$w/tb_stats +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s \
			| tee $(STATS_BUILD)/last.log; \
		cat $(STATS_BUILD)/last.log >>$(STATS_BUILD)/run.log; \
		grep -q "stats_unit: PASS" $(STATS_BUILD)/last.log || exit 1; \
	done; done
	@passes=$$(grep -c "stats_unit: PASS" $(STATS_BUILD)/run.log); \
	 runs=$$(( $(words $(STATS_WIDTHS)) * $(words $(STATS_SEEDS)) )); \
	 echo "stats_unit: $$passes of $$runs runs passed"; \
	 [ "$$passes" -eq "$$runs" ]

# unit lint through a flat-port harness, until the top level instantiates the unit
lint-stats:
	verilator --lint-only -Wall lint/waivers.vlt --top-module tvn_stats_lint \
		$(STATS_COMMON_FILES) $(LINT_FILES_STATS) dv/stats/tvn_stats_lint.sv
	slang -q --top tvn_stats_lint -f lint/slang.f \
		$(STATS_COMMON_FILES) $(LINT_FILES_STATS) dv/stats/tvn_stats_lint.sv

# yosys read of the unit through the same harness: no latch, loop, undriven or multiply driven net
elab-stats:
	@mkdir -p $(STATS_BUILD)
	yosys -q -l $(STATS_BUILD)/elab.log -p "\
		read_slang --top tvn_stats_lint $(STATS_COMMON_FILES) \
			$(filter-out %_checker.sv %_bind.sv,$(LINT_FILES_STATS)) dv/stats/tvn_stats_lint.sv; \
		hierarchy -check -top tvn_stats_lint; proc; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" >/dev/null
	@echo "elab-stats: clean"
