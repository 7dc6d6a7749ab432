# min-sum core: schedule ROM, unit testbench at Z = 8, 32, 64 and 512
MS_BUILD := $(BUILD)/ms

LINT_FILES_MS := \
	rtl/ms/tvn_ms_schedule_pkg.sv \
	rtl/ms/tvn_ms_pkg.sv \
	rtl/ms/tvn_ms_rotator.sv \
	rtl/ms/tvn_ms_datapath.sv \
	rtl/ms/tvn_ms_slot_memory.sv \
	rtl/ms/tvn_ms_readout.sv \
	rtl/ms/tvn_ms_control.sv \
	rtl/ms/tvn_ms.sv \
	rtl/ms/tvn_ms_checker.sv

MS_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	$(wildcard rtl/macros/*.sv) \
	rtl/common/tvn_sram_macro.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_sp.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	rtl/common/tvn_llr_load_if.sv \
	rtl/common/tvn_ms_ctrl_if.sv \
	rtl/common/tvn_source_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv

MS_MODEL_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c
MS_CODE_HEADER := $(MS_BUILD)/include/tvn_code.h

MS_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O2 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	-CFLAGS "-I$(abspath $(MS_BUILD)/include) -I$(abspath dv/model)"

MS_SOURCES := $(MS_COMMON_FILES) dv/model/tvn_model_dpi_pkg.sv $(LINT_FILES_MS) rtl/ms/tvn_ms_bind.sv \
	dv/ms/tvn_ms_tb.sv

TESTS += ms_schedule ms_z8 ms_z32 ms_z64 ms_z512
TEST_BUILDS += $(MS_BUILD)/z8/Vtvn_ms_tb $(MS_BUILD)/z32/Vtvn_ms_tb $(MS_BUILD)/z64/Vtvn_ms_tb \
	$(MS_BUILD)/z512/Vtvn_ms_tb
TEST_SOURCES += $(MS_CODE_HEADER)

.PHONY: test-ms_schedule test-ms_z8 test-ms_z32 test-ms_z64 test-ms_z512 test-ms_long

$(MS_CODE_HEADER): rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(dir $@)
	@$(PYTHON) dv/model/tvn_code.py $< $@

# the committed ROM must be what the generator writes today
test-ms_schedule:
	@mkdir -p $(MS_BUILD)
	@$(PYTHON) scripts/gen_schedule.py --output $(MS_BUILD)/tvn_ms_schedule_pkg.sv
	@cmp -s $(MS_BUILD)/tvn_ms_schedule_pkg.sv rtl/ms/tvn_ms_schedule_pkg.sv \
		&& echo "ms_schedule: ROM matches the generator, PASS" \
		|| (echo "ms_schedule: rtl/ms/tvn_ms_schedule_pkg.sv is stale, FAIL"; exit 1)

$(MS_BUILD)/z%/Vtvn_ms_tb: $(MS_SOURCES) $(MS_MODEL_C) $(MS_CODE_HEADER)
	@mkdir -p $(dir $@)
	@$(MS_VERILATOR) --Mdir $(dir $@) --top-module tvn_ms_tb -GZ=$* \
		$(MS_SOURCES) $(MS_MODEL_C) >$(dir $@)build.log 2>&1 \
		|| (tail -n 40 $(dir $@)build.log; exit 1)

# runs one binary, keeps its log, passes on a zero exit and a PASS line
define ms_run
	@$(MS_BUILD)/z$(1)/Vtvn_ms_tb +seed=$(2) +verilator+rand+reset+2 +verilator+seed+$(2) $(3) \
		>$(MS_BUILD)/$(4).log 2>&1; status=$$?; grep -v "^-" $(MS_BUILD)/$(4).log | tail -n 30; \
		test $$status -eq 0 && grep -q "ms_z$(1): PASS" $(MS_BUILD)/$(4).log
endef

# the smallest size that the core's parameter check accepts
test-ms_z8: $(MS_BUILD)/z8/Vtvn_ms_tb
	$(call ms_run,8,44,,ms_z8)

# the size at which make pnr lays out the core
test-ms_z32: $(MS_BUILD)/z32/Vtvn_ms_tb
	$(call ms_run,32,43,,ms_z32)

test-ms_z64: $(MS_BUILD)/z64/Vtvn_ms_tb
	$(call ms_run,64,41,+rounds=4,ms_z64)

test-ms_z512: $(MS_BUILD)/z512/Vtvn_ms_tb
	$(call ms_run,512,42,,ms_z512)

# outside CI: more seeds at both sizes
test-ms_long: $(MS_BUILD)/z64/Vtvn_ms_tb $(MS_BUILD)/z512/Vtvn_ms_tb
	$(call ms_run,64,101,+rounds=4,ms_long_z64)
	$(call ms_run,512,102,+rounds=3,ms_long_z512)

# Outside CI: the loads of every flop of the core synthesized alone, macros as black
# boxes, counted as cell inputs and ports on the flop's output. The flat-port top comes
# from the layout rule at the size asked for.
MS_LOADS_Z ?= 128
MS_LOADS_DIR := $(MS_BUILD)/loads_z$(MS_LOADS_Z)
MS_MACROS := $(basename $(notdir $(wildcard rtl/macros/*.sv)))

.PHONY: ms-loads
ms-loads: dv/ms/flop_loads.py
	@$(MAKE) --no-print-directory PNR_Z=$(MS_LOADS_Z) $(BUILD)/flow_z$(MS_LOADS_Z)_tvn_ms/top.sv
	@mkdir -p $(MS_LOADS_DIR)
	@yosys -q -l $(MS_LOADS_DIR)/yosys.log -p "read_slang -D SYNTHESIS --ignore-assertions \
		$(foreach macro,$(MS_MACROS),--blackboxed-module $(macro)) --top tvn_ms_flat \
		$(PNR_RTL) $(wildcard rtl/macros/*.sv) $(BUILD)/flow_z$(MS_LOADS_Z)_tvn_ms/top.sv; \
		synth -flatten -top tvn_ms_flat; \
		tee -q -o $(MS_LOADS_DIR)/stat.txt stat; write_json $(MS_LOADS_DIR)/netlist.json"
	@$(PYTHON) dv/ms/flop_loads.py $(MS_LOADS_DIR)/netlist.json --top tvn_ms_flat | tee $(MS_LOADS_DIR)/loads.txt
