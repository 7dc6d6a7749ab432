# bit-flipping decoder: unit testbench at Z = 64 and Z = 512 against the C model
BF_BUILD := $(BUILD)/bf

LINT_FILES_BF := \
	rtl/bf/tvn_bf_rotator.sv \
	rtl/bf/tvn_bf_popcount.sv \
	rtl/bf/tvn_bf_core.sv \
	rtl/bf/tvn_bf.sv \
	rtl/bf/tvn_bf_checker.sv

BF_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	$(wildcard rtl/macros/*.sv) \
	rtl/common/tvn_sram_macro.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv

BF_MODEL_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c
BF_CODE_HEADER := $(BF_BUILD)/include/tvn_code.h

BF_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O2 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	-CFLAGS "-I$(abspath $(BF_BUILD)/include) -I$(abspath dv/model)"

BF_SOURCES := $(BF_COMMON_FILES) dv/model/tvn_model_dpi_pkg.sv $(LINT_FILES_BF) rtl/bf/tvn_bf_bind.sv \
	dv/bf/tb_bf.sv

TESTS += bf_z64 bf_z512
TEST_BUILDS += $(BF_BUILD)/z64/Vtb_bf $(BF_BUILD)/z512/Vtb_bf
TEST_SOURCES += $(BF_CODE_HEADER)

.PHONY: test-bf_z64 test-bf_z512

$(BF_CODE_HEADER): rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(dir $@)
	@$(PYTHON) dv/model/tvn_code.py $< $@

$(BF_BUILD)/z%/Vtb_bf: $(BF_SOURCES) $(BF_MODEL_C) $(BF_CODE_HEADER)
	@mkdir -p $(dir $@)
	@$(BF_VERILATOR) --Mdir $(dir $@) --top-module tb_bf -GZ=$* \
		$(BF_SOURCES) $(BF_MODEL_C) >$(dir $@)build.log 2>&1 \
		|| (tail -n 40 $(dir $@)build.log; exit 1)

# runs one binary, keeps its log, passes on a zero exit and a PASS line
define bf_run
	@$(BF_BUILD)/z$(1)/Vtb_bf +seed=$(2) +rounds=$(3) +verilator+rand+reset+2 +verilator+seed+$(2) \
		>$(BF_BUILD)/bf_z$(1).log 2>&1; status=$$?; tail -n 20 $(BF_BUILD)/bf_z$(1).log; \
		test $$status -eq 0 && grep -q "bf_z$(1): PASS" $(BF_BUILD)/bf_z$(1).log
endef

test-bf_z64: $(BF_BUILD)/z64/Vtb_bf
	$(call bf_run,64,11,100)

test-bf_z512: $(BF_BUILD)/z512/Vtb_bf
	$(call bf_run,512,12,40)
