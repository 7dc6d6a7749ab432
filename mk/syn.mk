SYN_BUILD := $(BUILD)/syn

LINT_FILES_SYN := \
	rtl/common/tvn_read_lookup_if.sv \
	rtl/common/tvn_read_done_if.sv \
	rtl/common/tvn_hard_buf_if.sv \
	rtl/common/tvn_soft_write_if.sv \
	rtl/common/tvn_sweep_figures_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_event_if.sv \
	rtl/common/tvn_map_if.sv \
	rtl/common/tvn_llr_load_if.sv \
	rtl/common/tvn_table_if.sv \
	rtl/syn/tvn_syn_engine.sv \
	rtl/syn/tvn_syn_scan.sv \
	rtl/syn/tvn_syn.sv \
	rtl/syn/tvn_syn_checker.sv \
	rtl/syn/tvn_syn_bind.sv \
	rtl/llr/tvn_llr.sv \
	rtl/llr/tvn_llr_checker.sv

SYN_PACKAGES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv

SYN_RAM_FILES := \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

SYN_VERILATOR := verilator --binary --timing --assert -j 4 -O1 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

SYN_RUN_FLAGS := +verilator+rand+reset+2

TESTS += syn_unit llr_unit

.PHONY: test-syn_unit test-llr_unit

# syndrome unit at both circulant sizes, line rate measured at 512
test-syn_unit:
	@mkdir -p $(SYN_BUILD)/syn_unit_64 $(SYN_BUILD)/syn_unit_512
	$(SYN_VERILATOR) --Mdir $(SYN_BUILD)/syn_unit_64 --top-module tb_syn -o tb_syn -GZ=64 \
		$(SYN_PACKAGES) $(filter-out rtl/llr/%,$(LINT_FILES_SYN)) dv/syn/tb_syn.sv
	$(SYN_VERILATOR) --Mdir $(SYN_BUILD)/syn_unit_512 --top-module tb_syn -o tb_syn -GZ=512 \
		$(SYN_PACKAGES) $(filter-out rtl/llr/%,$(LINT_FILES_SYN)) dv/syn/tb_syn.sv
	$(SYN_BUILD)/syn_unit_64/tb_syn $(SYN_RUN_FLAGS) +verilator+seed+21 \
		| tee $(SYN_BUILD)/syn_unit_64/run.log
	$(SYN_BUILD)/syn_unit_512/tb_syn $(SYN_RUN_FLAGS) +verilator+seed+22 \
		| tee $(SYN_BUILD)/syn_unit_512/run.log
	@grep -q "syn_unit: PASS" $(SYN_BUILD)/syn_unit_64/run.log
	@grep -q "syn_unit: PASS" $(SYN_BUILD)/syn_unit_512/run.log

test-llr_unit:
	@mkdir -p $(SYN_BUILD)/llr_unit
	$(SYN_VERILATOR) --Mdir $(SYN_BUILD)/llr_unit --top-module tb_llr -o tb_llr -GZ=512 \
		$(SYN_PACKAGES) $(SYN_RAM_FILES) $(filter-out rtl/syn/%,$(LINT_FILES_SYN)) \
		dv/llr/tb_llr.sv
	$(SYN_BUILD)/llr_unit/tb_llr $(SYN_RUN_FLAGS) +verilator+seed+23 \
		| tee $(SYN_BUILD)/llr_unit/run.log
	@grep -q "llr_unit: PASS" $(SYN_BUILD)/llr_unit/run.log
