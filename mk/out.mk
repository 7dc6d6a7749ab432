# output unit and register block
OUT_BUILD := $(BUILD)/out

LINT_FILES_OUT := rtl/out/tvn_out.sv rtl/out/tvn_out_checker.sv
LINT_FILES_REGS := rtl/regs/tvn_regs.sv rtl/regs/tvn_regs_checker.sv

OUT_COMMON_FILES := rtl/common/tvn_pkg.sv rtl/common/tvn_code_pkg.sv rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_source_if.sv rtl/common/tvn_commit_if.sv rtl/common/tvn_crc_result_if.sv \
	rtl/common/tvn_kill_if.sv rtl/common/tvn_event_if.sv rtl/common/tvn_config_if.sv \
	rtl/common/tvn_table_if.sv rtl/common/tvn_ram_sp.sv rtl/common/tvn_sram_macro.sv \
	$(wildcard rtl/macros/fakeram7_*.sv)

OUT_VERILATOR := verilator --binary --timing --assert -j 0 -O2 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique

TESTS += out_unit regs_unit

.PHONY: test-out_unit test-regs_unit

# the unit runs at both circulant sizes, the smaller one with more traffic
test-out_unit:
	@mkdir -p $(OUT_BUILD)
	$(OUT_VERILATOR) -GZ=64 -GRandomCount=300 --Mdir $(OUT_BUILD)/out_z64 --top-module tb_out \
		$(OUT_COMMON_FILES) $(LINT_FILES_OUT) rtl/out/tvn_out_bind.sv dv/out/tb_out.sv \
		-o tb_out >$(OUT_BUILD)/out_z64.build.log 2>&1 || (tail -n 30 $(OUT_BUILD)/out_z64.build.log; exit 1)
	$(OUT_BUILD)/out_z64/tb_out +verilator+rand+reset+2 | tee $(OUT_BUILD)/out_z64.log
	@grep -q "out_unit Z=64: PASS" $(OUT_BUILD)/out_z64.log
	$(OUT_VERILATOR) -GZ=512 -GRandomCount=40 --Mdir $(OUT_BUILD)/out_z512 --top-module tb_out \
		$(OUT_COMMON_FILES) $(LINT_FILES_OUT) rtl/out/tvn_out_bind.sv dv/out/tb_out.sv \
		-o tb_out >$(OUT_BUILD)/out_z512.build.log 2>&1 || (tail -n 30 $(OUT_BUILD)/out_z512.build.log; exit 1)
	$(OUT_BUILD)/out_z512/tb_out +verilator+rand+reset+2 | tee $(OUT_BUILD)/out_z512.log
	@grep -q "out_unit Z=512: PASS" $(OUT_BUILD)/out_z512.log

test-regs_unit:
	@mkdir -p $(OUT_BUILD)
	$(OUT_VERILATOR) --Mdir $(OUT_BUILD)/regs --top-module tb_regs \
		$(OUT_COMMON_FILES) $(LINT_FILES_REGS) rtl/regs/tvn_regs_bind.sv dv/regs/tb_regs.sv \
		-o tb_regs >$(OUT_BUILD)/regs.build.log 2>&1 || (tail -n 30 $(OUT_BUILD)/regs.build.log; exit 1)
	$(OUT_BUILD)/regs/tb_regs +verilator+rand+reset+2 | tee $(OUT_BUILD)/regs.log
	@grep -q "regs_unit: PASS" $(OUT_BUILD)/regs.log
