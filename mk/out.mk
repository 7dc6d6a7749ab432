# output unit and register block
OUT_BUILD := $(BUILD)/out

LINT_FILES_OUT := rtl/out/tvn_out_stream.sv rtl/out/tvn_out.sv rtl/out/tvn_out_checker.sv
LINT_FILES_REGS := rtl/regs/tvn_regs.sv rtl/regs/tvn_regs_checker.sv

OUT_COMMON_FILES := rtl/common/tvn_pkg.sv rtl/common/tvn_code_pkg.sv rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_source_if.sv rtl/common/tvn_commit_if.sv rtl/common/tvn_crc_result_if.sv \
	rtl/common/tvn_accumulate_if.sv \
	rtl/common/tvn_kill_if.sv rtl/common/tvn_event_if.sv rtl/common/tvn_config_if.sv \
	rtl/common/tvn_table_if.sv rtl/common/tvn_ram_1r1w.sv rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_scrambler.sv rtl/common/tvn_crc_step.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

OUT_SOURCES := $(OUT_COMMON_FILES) $(LINT_FILES_OUT) rtl/out/tvn_out_bind.sv dv/out/tb_out.sv
REGS_SOURCES := $(OUT_COMMON_FILES) rtl/common/tvn_write_report_if.sv rtl/common/tvn_rbd_regs_if.sv \
	$(LINT_FILES_REGS) rtl/regs/tvn_regs_bind.sv dv/regs/tb_regs.sv

OUT_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O2 -Wno-fatal -Wno-lint -Wno-style \
	$(VERILATOR_ELAB_ERRORS) --x-assign unique --x-initial unique

# the smaller size runs with more traffic
OUT_RANDOM_COUNT_64 := 300
OUT_RANDOM_COUNT_512 := 40

TESTS += out_unit regs_unit
TEST_BUILDS += $(OUT_BUILD)/out_z64/tb_out $(OUT_BUILD)/out_z512/tb_out $(OUT_BUILD)/regs/tb_regs

.PHONY: test-out_unit test-out_unit_z64 test-out_unit_z512 test-regs_unit

$(OUT_BUILD)/out_z%/tb_out: $(OUT_SOURCES)
	@mkdir -p $(@D)
	@$(OUT_VERILATOR) -GZ=$* -GRandomCount=$(OUT_RANDOM_COUNT_$*) --Mdir $(@D) --top-module tb_out \
		$(OUT_SOURCES) -o tb_out >$(OUT_BUILD)/out_z$*.build.log 2>&1 \
		|| (tail -n 30 $(OUT_BUILD)/out_z$*.build.log; exit 1)

test-out_unit_z64 test-out_unit_z512: test-out_unit_z%: $(OUT_BUILD)/out_z%/tb_out
	$< +verilator+rand+reset+2 | tee $(OUT_BUILD)/out_z$*.log
	@grep -q "out_unit Z=$*: PASS" $(OUT_BUILD)/out_z$*.log

test-out_unit: test-out_unit_z64 test-out_unit_z512

$(OUT_BUILD)/regs/tb_regs: $(REGS_SOURCES)
	@mkdir -p $(@D)
	@$(OUT_VERILATOR) --Mdir $(@D) --top-module tb_regs $(REGS_SOURCES) \
		-o tb_regs >$(OUT_BUILD)/regs.build.log 2>&1 || (tail -n 30 $(OUT_BUILD)/regs.build.log; exit 1)

test-regs_unit: $(OUT_BUILD)/regs/tb_regs
	$< +verilator+rand+reset+2 | tee $(OUT_BUILD)/regs.log
	@grep -q "regs_unit: PASS" $(OUT_BUILD)/regs.log
