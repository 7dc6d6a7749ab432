# parity rebuild: unit testbench at Z = 64 and Z = 512 with its own reference words
RBD_BUILD := $(BUILD)/rbd

LINT_FILES_RBD := \
	rtl/rbd/tvn_rbd_table.sv \
	rtl/rbd/tvn_rbd_slot.sv \
	rtl/rbd/tvn_rbd_accum.sv \
	rtl/rbd/tvn_rbd.sv \
	rtl/rbd/tvn_rbd_checker.sv \
	rtl/rbd/tvn_rbd_bind.sv

RBD_COMMON_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_code_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_rbd_reserve_if.sv \
	rtl/common/tvn_peer_if.sv \
	rtl/common/tvn_accumulate_if.sv \
	rtl/common/tvn_source_if.sv \
	rtl/common/tvn_rbd_regs_if.sv \
	rtl/common/tvn_accept_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_event_if.sv \
	rtl/common/tvn_keep_copy.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_ram_sp.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_sram_macro.sv \
	rtl/common/tvn_regfile_macro.sv \
	$(wildcard rtl/macros/fakeram7_*.sv) \
	$(wildcard rtl/macros/fakeregfile_*.sv)

RBD_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	-Idv/tb --top-module tb_rbd

RBD_SOURCES := $(RBD_COMMON_FILES) $(LINT_FILES_RBD) dv/rbd/tb_rbd.sv

TESTS += rbd_unit
TEST_BUILDS += $(RBD_BUILD)/z64/tb_rbd $(RBD_BUILD)/z512/tb_rbd

.PHONY: test-rbd_unit test-rbd_z64 test-rbd_z512 lint-rbd elab-rbd

$(RBD_BUILD)/z%/tb_rbd: $(RBD_SOURCES) dv/tb/tvn_tb_rng.svh
	@mkdir -p $(@D)
	@$(RBD_VERILATOR) --Mdir $(@D) -GZ=$* -o tb_rbd $(RBD_SOURCES) >$(@D)/build.log 2>&1 \
		|| { tail -n 40 $(@D)/build.log; exit 1; }

# one fixed seed per circulant size, a pass needs a zero exit and the PASS line
test-rbd_z64 test-rbd_z512: test-rbd_z%: $(RBD_BUILD)/z%/tb_rbd
	@$(RBD_BUILD)/z$*/tb_rbd +verilator+rand+reset+2 +verilator+seed+$(if $(filter 64,$*),61,62) \
		+seed=$(if $(filter 64,$*),61,62) >$(RBD_BUILD)/z$*/run.log 2>&1; status=$$?; \
		grep -E "rbd_unit|ERROR|^  [0-9]" $(RBD_BUILD)/z$*/run.log | tail -n 4; \
		test $$status -eq 0 && grep -q "rbd_unit Z=$*: PASS" $(RBD_BUILD)/z$*/run.log

test-rbd_unit: test-rbd_z64 test-rbd_z512

# the unit alone through a flat wrapper, at both circulant sizes
lint-rbd:
	@for z in 64 512; do \
	  echo "verilator -Wall tvn_rbd Z=$$z"; \
	  verilator --lint-only -Wall --top-module tvn_rbd_lint_top lint/waivers.vlt \
	    -GZ=$$z $(RBD_COMMON_FILES) $(LINT_FILES_RBD) dv/rbd/tvn_rbd_lint_top.sv || exit 1; \
	  echo "slang tvn_rbd Z=$$z"; \
	  slang -q -G Z=$$z --top tvn_rbd_lint_top -f lint/slang.f \
	    $(RBD_COMMON_FILES) $(LINT_FILES_RBD) dv/rbd/tvn_rbd_lint_top.sv || exit 1; \
	done
	@echo "lint-rbd: clean"

# yosys read of the unit at Z = 512: no latch, loop, undriven or multiply driven net
elab-rbd:
	@mkdir -p $(RBD_BUILD)
	@TMPDIR=/tmp yosys -q -l $(RBD_BUILD)/elab.log -p "\
		read_slang -G Z=512 --top tvn_rbd_lint_top $(RBD_COMMON_FILES) \
			$(filter-out %_checker.sv %_bind.sv,$(LINT_FILES_RBD)) dv/rbd/tvn_rbd_lint_top.sv; \
		hierarchy -check -top tvn_rbd_lint_top; proc; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" >/dev/null
	@echo "elab-rbd: clean"
