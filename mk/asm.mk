ASM_BUILD := $(BUILD)/asm

LINT_FILES_ASM := \
	rtl/asm/tvn_asm.sv \
	rtl/asm/tvn_asm_checker.sv \
	rtl/asm/tvn_asm_bind.sv

ASM_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_soft_reserve_if.sv \
	rtl/common/tvn_soft_write_if.sv \
	rtl/common/tvn_soft_read_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv)

ASM_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module tb_asm

ASM_RUN_FLAGS := +verilator+rand+reset+2

TESTS += asm_z64 asm_z512
TEST_BUILDS += $(ASM_BUILD)/z64/tb_asm $(ASM_BUILD)/z512/tb_asm

.PHONY: test-asm_z64 test-asm_z512 lint-asm

# one build and one fixed seed per circulant size
$(ASM_BUILD)/z%/tb_asm: $(ASM_COMMON_FILES) $(LINT_FILES_ASM) dv/asm/tb_asm.sv
	@mkdir -p $(@D)
	$(ASM_VERILATOR) --Mdir $(@D) -GZ=$* -o tb_asm \
		$(ASM_COMMON_FILES) $(LINT_FILES_ASM) dv/asm/tb_asm.sv \
		>$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

test-asm_z64 test-asm_z512: test-asm_z%: $(ASM_BUILD)/z%/tb_asm
	$(ASM_BUILD)/z$*/tb_asm $(ASM_RUN_FLAGS) +verilator+seed+$(if $(filter 64,$*),41,42) \
		| tee $(ASM_BUILD)/z$*/run.log
	@grep -q "asm_unit Z=$*: PASS" $(ASM_BUILD)/z$*/run.log

# the unit alone through a flat wrapper, at both circulant sizes
lint-asm:
	@for z in 64 512; do \
	  echo "verilator -Wall tvn_asm Z=$$z"; \
	  verilator --lint-only -Wall --top-module tvn_asm_lint_top lint/waivers.vlt -GZ=$$z \
	    $(ASM_COMMON_FILES) $(LINT_FILES_ASM) dv/asm/tvn_asm_lint_top.sv || exit 1; \
	  echo "slang tvn_asm Z=$$z"; \
	  slang -q -G Z=$$z --top tvn_asm_lint_top \
	    $(ASM_COMMON_FILES) $(LINT_FILES_ASM) dv/asm/tvn_asm_lint_top.sv || exit 1; \
	done
	@echo "lint-asm: clean"
