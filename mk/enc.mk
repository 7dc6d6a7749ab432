# write-path encoder: unit testbench at Z = 64 and Z = 512 against the C model
ENC_BUILD := $(BUILD)/enc

LINT_FILES_ENC := \
	rtl/enc/tvn_enc.sv \
	rtl/enc/tvn_enc_checker.sv \
	rtl/enc/tvn_enc_bind.sv

ENC_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_write_report_if.sv \
	rtl/common/tvn_block_engine.sv \
	rtl/common/tvn_scrambler.sv \
	rtl/common/tvn_crc_step.sv \
	rtl/common/tvn_keep_copy.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_fifo_checker.sv

ENC_MODEL_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c
ENC_CODE_HEADER := $(ENC_BUILD)/include/tvn_code.h

ENC_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O2 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	-CFLAGS "-I$(abspath $(ENC_BUILD)/include) -I$(abspath dv/model)"

ENC_SOURCES := $(ENC_COMMON_FILES) dv/model/tvn_model_dpi_pkg.sv $(LINT_FILES_ENC) dv/enc/tb_enc.sv

TESTS += enc_z64 enc_z512
TEST_BUILDS += $(ENC_BUILD)/z64/tb_enc $(ENC_BUILD)/z512/tb_enc
TEST_SOURCES += $(ENC_CODE_HEADER)

.PHONY: test-enc_z64 test-enc_z512 lint-enc

$(ENC_CODE_HEADER): rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(dir $@)
	@$(PYTHON) dv/model/tvn_code.py $< $@

$(ENC_BUILD)/z%/tb_enc: $(ENC_SOURCES) $(ENC_MODEL_C) $(ENC_CODE_HEADER)
	@mkdir -p $(@D)
	@$(ENC_VERILATOR) --Mdir $(@D) --top-module tb_enc -GZ=$* -o tb_enc \
		$(ENC_SOURCES) $(ENC_MODEL_C) >$(@D)/build.log 2>&1 \
		|| (tail -n 40 $(@D)/build.log; exit 1)

# one fixed seed per circulant size, a pass needs a zero exit and the PASS line
test-enc_z64 test-enc_z512: test-enc_z%: $(ENC_BUILD)/z%/tb_enc
	@$(ENC_BUILD)/z$*/tb_enc +verilator+rand+reset+2 +verilator+seed+$(if $(filter 64,$*),51,52) \
		>$(ENC_BUILD)/z$*/run.log 2>&1; status=$$?; tail -n 20 $(ENC_BUILD)/z$*/run.log; \
		test $$status -eq 0 && grep -q "enc_unit Z=$*: PASS" $(ENC_BUILD)/z$*/run.log

# the unit alone through a flat wrapper, at both circulant sizes
lint-enc:
	@for z in 64 512; do \
	  echo "verilator -Wall tvn_enc Z=$$z"; \
	  verilator --lint-only -Wall --top-module tvn_enc_lint_top lint/waivers.vlt -GZ=$$z \
	    $(ENC_COMMON_FILES) $(LINT_FILES_ENC) dv/enc/tvn_enc_lint_top.sv || exit 1; \
	  echo "slang tvn_enc Z=$$z"; \
	  slang -q -G Z=$$z --top tvn_enc_lint_top \
	    $(ENC_COMMON_FILES) $(LINT_FILES_ENC) dv/enc/tvn_enc_lint_top.sv || exit 1; \
	done
	@echo "lint-enc: clean"
