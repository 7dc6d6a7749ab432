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
	rtl/common/tvn_block_engine.sv \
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
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

SYN_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS)

SYN_RUN_FLAGS := +verilator+rand+reset+2

TESTS += syn_unit llr_unit
TEST_BUILDS += $(SYN_BUILD)/syn_unit_64/tb_syn $(SYN_BUILD)/syn_unit_512/tb_syn $(SYN_BUILD)/llr_unit/tb_llr

.PHONY: test-syn_unit test-syn_unit_z64 test-syn_unit_z512 test-llr_unit

SYN_UNIT_FILES := $(SYN_PACKAGES) $(filter-out rtl/llr/%,$(LINT_FILES_SYN)) dv/syn/tb_syn.sv
LLR_UNIT_FILES := $(SYN_PACKAGES) $(SYN_RAM_FILES) $(filter-out rtl/syn/%,$(LINT_FILES_SYN)) \
	rtl/llr/tvn_llr_bind.sv dv/llr/tb_llr.sv

SYN_SEED_64 := 21
SYN_SEED_512 := 22

$(SYN_BUILD)/syn_unit_%/tb_syn: $(SYN_UNIT_FILES)
	@mkdir -p $(@D)
	$(SYN_VERILATOR) --Mdir $(@D) --top-module tb_syn -o tb_syn -GZ=$* $(SYN_UNIT_FILES)

# syndrome unit at both circulant sizes, line rate measured at 512
test-syn_unit_z64 test-syn_unit_z512: test-syn_unit_z%: $(SYN_BUILD)/syn_unit_%/tb_syn
	$< $(SYN_RUN_FLAGS) +verilator+seed+$(SYN_SEED_$*) | tee $(SYN_BUILD)/syn_unit_$*/run.log
	@grep -q "syn_unit: PASS" $(SYN_BUILD)/syn_unit_$*/run.log

test-syn_unit: test-syn_unit_z64 test-syn_unit_z512

$(SYN_BUILD)/llr_unit/tb_llr: $(LLR_UNIT_FILES)
	@mkdir -p $(@D)
	$(SYN_VERILATOR) --Mdir $(@D) --top-module tb_llr -o tb_llr -GZ=512 $(LLR_UNIT_FILES)

test-llr_unit: $(SYN_BUILD)/llr_unit/tb_llr
	$< $(SYN_RUN_FLAGS) +verilator+seed+23 | tee $(SYN_BUILD)/llr_unit/run.log
	@grep -q "llr_unit: PASS" $(SYN_BUILD)/llr_unit/run.log
