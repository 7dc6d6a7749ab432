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
	rtl/common/tvn_fifo_checker.sv

LINT_FILES_SCHED := \
	rtl/common/tvn_hard_buf_if.sv \
	rtl/common/tvn_job_if.sv \
	rtl/common/tvn_decode_result_if.sv \
	rtl/common/tvn_map_if.sv \
	rtl/common/tvn_ms_ctrl_if.sv \
	rtl/common/tvn_source_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/sched/tvn_sched_reader.sv \
	rtl/sched/tvn_sched.sv \
	rtl/sched/tvn_sched_checker.sv

SCHED_VERILATOR := verilator --binary --timing --assert -j 0 -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

TESTS += ram_unit fifo_unit sched_unit

.PHONY: test-ram_unit test-fifo_unit test-sched_unit

test-ram_unit:
	@mkdir -p $(SCHED_BUILD)/ram_unit
	@$(SCHED_VERILATOR) --Mdir $(SCHED_BUILD)/ram_unit --top-module tb_ram -o tb_ram \
		$(LINT_FILES_COMMON) $(SIM_FILES_MACROS) \
		dv/sched/tb_ram_sp_case.sv dv/sched/tb_ram_1r1w_case.sv dv/sched/tb_ram.sv \
		>$(SCHED_BUILD)/ram_unit/build.log 2>&1 || (tail -n 30 $(SCHED_BUILD)/ram_unit/build.log; exit 1)
	@$(SCHED_BUILD)/ram_unit/tb_ram +verilator+rand+reset+2 +verilator+seed+11 \
		| tee $(SCHED_BUILD)/ram_unit/run.log
	@grep -q "ram_unit: PASS" $(SCHED_BUILD)/ram_unit/run.log

test-fifo_unit:
	@mkdir -p $(SCHED_BUILD)/fifo_unit
	@$(SCHED_VERILATOR) --Mdir $(SCHED_BUILD)/fifo_unit --top-module tb_fifo -o tb_fifo \
		$(LINT_FILES_COMMON) dv/sched/tb_fifo_case.sv dv/sched/tb_fifo.sv \
		>$(SCHED_BUILD)/fifo_unit/build.log 2>&1 || (tail -n 30 $(SCHED_BUILD)/fifo_unit/build.log; exit 1)
	@$(SCHED_BUILD)/fifo_unit/tb_fifo +verilator+rand+reset+2 +verilator+seed+12 \
		| tee $(SCHED_BUILD)/fifo_unit/run.log
	@grep -q "fifo_unit: PASS" $(SCHED_BUILD)/fifo_unit/run.log

SCHED_TB_FILES := $(LINT_FILES_COMMON) $(SIM_FILES_MACROS) $(LINT_FILES_SCHED) \
	dv/sched/tb_sched.sv

test-sched_unit:
	@mkdir -p $(SCHED_BUILD)/sched_unit $(SCHED_BUILD)/sched_unit_512
	@$(SCHED_VERILATOR) --Mdir $(SCHED_BUILD)/sched_unit --top-module tb_sched -o tb_sched \
		$(SCHED_TB_FILES) >$(SCHED_BUILD)/sched_unit/build.log 2>&1 \
		|| (tail -n 30 $(SCHED_BUILD)/sched_unit/build.log; exit 1)
	@$(SCHED_VERILATOR) --Mdir $(SCHED_BUILD)/sched_unit_512 --top-module tb_sched -o tb_sched \
		-GZ=512 -GJobs=300 $(SCHED_TB_FILES) >$(SCHED_BUILD)/sched_unit_512/build.log 2>&1 \
		|| (tail -n 30 $(SCHED_BUILD)/sched_unit_512/build.log; exit 1)
	@$(SCHED_BUILD)/sched_unit/tb_sched +verilator+rand+reset+2 +verilator+seed+13 \
		| tee $(SCHED_BUILD)/sched_unit/run.log
	@$(SCHED_BUILD)/sched_unit_512/tb_sched +verilator+rand+reset+2 +verilator+seed+14 \
		| tee $(SCHED_BUILD)/sched_unit_512/run.log
	@grep -q "sched_unit: PASS" $(SCHED_BUILD)/sched_unit/run.log
	@grep -q "sched_unit: PASS" $(SCHED_BUILD)/sched_unit_512/run.log
