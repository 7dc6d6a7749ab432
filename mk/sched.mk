SCHED_BUILD := $(BUILD)/sched

SIM_FILES_MACROS := $(wildcard rtl/macros/*.sv)

LINT_FILES_COMMON := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_sram_macro.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_sp.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	rtl/common/tvn_fifo_checker.sv

LINT_FILES_SCHED := \
	rtl/common/tvn_hard_buf_if.sv \
	rtl/common/tvn_job_if.sv \
	rtl/common/tvn_decode_result_if.sv \
	rtl/common/tvn_map_if.sv \
	rtl/common/tvn_ms_ctrl_if.sv \
	rtl/common/tvn_source_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_soft_read_if.sv \
	rtl/common/tvn_stats_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/sched/tvn_sched_reader.sv \
	rtl/sched/tvn_sched_soft_queue.sv \
	rtl/sched/tvn_sched_load.sv \
	rtl/sched/tvn_sched_bypass.sv \
	rtl/sched/tvn_sched_store.sv \
	rtl/sched/tvn_sched_flip.sv \
	rtl/sched/tvn_sched.sv \
	rtl/sched/tvn_sched_checker.sv

SCHED_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS)

TESTS += ram_unit fifo_unit sched_unit
TEST_BUILDS += $(SCHED_BUILD)/ram_unit/tb_ram $(SCHED_BUILD)/fifo_unit/tb_fifo \
	$(foreach v,sched_unit sched_unit_512 sched_unit_bf sched_unit_bf_512,$(SCHED_BUILD)/$(v)/tb_sched)

.PHONY: test-ram_unit test-fifo_unit test-sched_unit test-sched_unit_z64

RAM_TB_FILES := $(LINT_FILES_COMMON) $(SIM_FILES_MACROS) \
	dv/sched/tb_ram_sp_case.sv dv/sched/tb_ram_1r1w_case.sv dv/sched/tb_ram.sv
FIFO_TB_FILES := $(LINT_FILES_COMMON) dv/sched/tb_fifo_case.sv dv/sched/tb_fifo.sv

$(SCHED_BUILD)/ram_unit/tb_ram: $(RAM_TB_FILES)
	@mkdir -p $(@D)
	@$(SCHED_VERILATOR) --Mdir $(@D) --top-module tb_ram -o tb_ram $(RAM_TB_FILES) \
		>$(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)

test-ram_unit: $(SCHED_BUILD)/ram_unit/tb_ram
	@$< +verilator+rand+reset+2 +verilator+seed+11 | tee $(SCHED_BUILD)/ram_unit/run.log
	@grep -q "ram_unit: PASS" $(SCHED_BUILD)/ram_unit/run.log

$(SCHED_BUILD)/fifo_unit/tb_fifo: $(FIFO_TB_FILES)
	@mkdir -p $(@D)
	@$(SCHED_VERILATOR) --Mdir $(@D) --top-module tb_fifo -o tb_fifo $(FIFO_TB_FILES) \
		>$(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)

test-fifo_unit: $(SCHED_BUILD)/fifo_unit/tb_fifo
	@$< +verilator+rand+reset+2 +verilator+seed+12 | tee $(SCHED_BUILD)/fifo_unit/run.log
	@grep -q "fifo_unit: PASS" $(SCHED_BUILD)/fifo_unit/run.log

SCHED_TB_FILES := $(LINT_FILES_COMMON) $(SIM_FILES_MACROS) $(LINT_FILES_SCHED) \
	rtl/bf/tvn_bf_rotator.sv rtl/bf/tvn_bf_popcount.sv rtl/bf/tvn_bf_core.sv rtl/bf/tvn_bf.sv \
	rtl/bf/tvn_bf_checker.sv rtl/sched/tvn_sched_bind.sv dv/model/tvn_model_dpi_pkg.sv \
	dv/sched/tb_sched.sv

# the testbench links the C model in every variant, and only the bit-flipping ones call it
SCHED_MODEL_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c
SCHED_MODEL_FLAGS := -CFLAGS "-I$(abspath $(BF_BUILD)/include) -I$(abspath dv/model)"

# variant name, then its parameters
SCHED_VARIANTS := sched_unit:-GZ=64 \
	sched_unit_512:-GZ=512,-GJobs=300 \
	sched_unit_bf:-GZ=64,-GEnableBitFlip=1 \
	sched_unit_bf_512:-GZ=512,-GJobs=1200,-GEnableBitFlip=1

$(SCHED_BUILD)/%/tb_sched: $(SCHED_TB_FILES) $(SCHED_MODEL_C) $(BF_CODE_HEADER)
	@mkdir -p $(dir $@)
	@$(SCHED_VERILATOR) $(SCHED_MODEL_FLAGS) --Mdir $(dir $@) --top-module tb_sched -o tb_sched \
		$(subst $(comma), ,$(patsubst $*:%,%,$(filter $*:%,$(SCHED_VARIANTS)))) \
		$(SCHED_TB_FILES) $(SCHED_MODEL_C) >$(dir $@)build.log 2>&1 \
		|| (tail -n 30 $(dir $@)build.log; exit 1)

comma := ,

# runs one variant with its seed and passes on a zero exit and a PASS line
define sched_run
	@$(SCHED_BUILD)/$(1)/tb_sched +verilator+rand+reset+2 +verilator+seed+$(2) \
		>$(SCHED_BUILD)/$(1)/run.log 2>&1; status=$$?; tail -n 12 $(SCHED_BUILD)/$(1)/run.log; \
		test $$status -eq 0 && grep -q "sched_unit: PASS" $(SCHED_BUILD)/$(1)/run.log
endef

test-sched_unit_z64: $(foreach v,sched_unit sched_unit_bf,$(SCHED_BUILD)/$(v)/tb_sched)
	$(call sched_run,sched_unit,13)
	$(call sched_run,sched_unit_bf,15)

test-sched_unit: $(foreach v,sched_unit sched_unit_512 sched_unit_bf sched_unit_bf_512,$(SCHED_BUILD)/$(v)/tb_sched)
	$(call sched_run,sched_unit,13)
	$(call sched_run,sched_unit_512,14)
	$(call sched_run,sched_unit_bf,15)
	$(call sched_run,sched_unit_bf_512,16)
