TRK_BUILD := $(BUILD)/trk

LINT_FILES_TRK := \
	rtl/trk/tvn_trk_history.sv \
	rtl/trk/tvn_trk_search.sv \
	rtl/trk/tvn_trk.sv \
	rtl/trk/tvn_trk_checker.sv \
	rtl/trk/tvn_trk_bind.sv

TRK_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/seq/tvn_seq_pkg.sv \
	rtl/common/tvn_sweep_if.sv \
	rtl/common/tvn_sweep_figures_if.sv \
	rtl/common/tvn_history_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

TRK_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Idv/tb --top-module tb_trk

TRK_SEEDS := 1 2 3

TESTS += trk_unit
TEST_BUILDS += $(TRK_BUILD)/tb_trk

.PHONY: test-trk_unit lint-trk elab-trk

$(TRK_BUILD)/tb_trk: $(TRK_COMMON_FILES) $(LINT_FILES_TRK) dv/trk/tb_trk.sv
	@mkdir -p $(TRK_BUILD)
	@$(TRK_VERILATOR) --Mdir $(TRK_BUILD) -o tb_trk $(TRK_COMMON_FILES) $(LINT_FILES_TRK) \
		dv/trk/tb_trk.sv >$(TRK_BUILD)/build.log 2>&1 || { tail -n 20 $(TRK_BUILD)/build.log; exit 1; }

test-trk_unit: $(TRK_BUILD)/tb_trk
	@rm -f $(TRK_BUILD)/run.log
	@for s in $(TRK_SEEDS); do \
		$(TRK_BUILD)/tb_trk +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s \
			| tee $(TRK_BUILD)/last.log; \
		cat $(TRK_BUILD)/last.log >>$(TRK_BUILD)/run.log; \
		grep -q "trk_unit: PASS" $(TRK_BUILD)/last.log || exit 1; \
	done
	@passes=$$(grep -c "trk_unit: PASS" $(TRK_BUILD)/run.log); \
	 echo "trk_unit: $$passes of $(words $(TRK_SEEDS)) runs passed"; \
	 [ "$$passes" -eq $(words $(TRK_SEEDS)) ]

# unit lint through a flat-port harness, until the top level instantiates the unit
lint-trk:
	verilator --lint-only -Wall lint/waivers.vlt dv/trk/tvn_trk_lint.vlt --top-module tvn_trk_lint \
		$(TRK_COMMON_FILES) $(LINT_FILES_TRK) dv/trk/tvn_trk_lint.sv
	slang -q --top tvn_trk_lint -f lint/slang.f $(TRK_COMMON_FILES) $(LINT_FILES_TRK) \
		dv/trk/tvn_trk_lint.sv

# yosys read of the unit through the same harness: no latch, loop, undriven or multiply driven net
elab-trk:
	@mkdir -p $(TRK_BUILD)
	yosys -q -l $(TRK_BUILD)/elab.log -p "\
		read_slang --top tvn_trk_lint $(TRK_COMMON_FILES) $(filter-out %_checker.sv %_bind.sv,$(LINT_FILES_TRK)) \
			dv/trk/tvn_trk_lint.sv; \
		hierarchy -check -top tvn_trk_lint; proc; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" >/dev/null
	@echo "elab-trk: clean"
