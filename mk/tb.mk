# top-level testbench: the Z = 64 build with every option is the instrumented one in
# coverage.mk, beside a Z = 512 build and a Z = 64 build with no option
TB_BUILD := $(BUILD)/tb
TB_Z64 := $(COV_Z64)
TB_Z512 := $(BUILD)/tb_z512
TB_BARE := $(BUILD)/tb_bare
TB_OPTIONS := -GEnableBitFlip=1 -GEnableTracker=1 -GEnableStats=1
TB_BARE_OPTIONS := -GEnableBitFlip=0 -GEnableTracker=0 -GEnableStats=0
TB_TOP_LIST := rtl/tvn_top_sim.f

TB_MODEL_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c
TB_MODEL_SV := dv/model/tvn_model_dpi_pkg.sv
TB_SOURCES := dv/tb/tvn_tb_pkg.sv
TB_INCLUDES := $(wildcard dv/tb/*.svh)

TB_CODE_HEADER := $(TB_BUILD)/include/tvn_code.h

TB_VERILATOR := $(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O1 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) --timescale 1ns/1ps -Idv/tb \
	-CFLAGS "-I$(abspath dv/model) -I$(abspath $(TB_BUILD)/include)"

TB_Z64_TESTS := clean erased hard retry uncorrectable budget_zero cancel timeout tag_reuse \
	flash_errors bad_commands budget_edges reset registers interrupt random \
	soft valley valley_flat history soft_cancel sweep_cancel soft_fault llr_saturate soft_preempt \
	soft_iter_limit soft_backpressure soft_reset stats random_soft idle_write soft_kill \
	stress stress_soft stress_reset meet_commands meet_cancel meet_bursts meet_irq meet_registers meet_stats \
	meet_soft_wait meet_reset meet_id_reuse meet_reserved \
	spec_counter_delay spec_cancel_delay spec_wait_tier spec_unknown_errors spec_id_lookup \
	start_wait stress_reset_pulse soft_priority sweep_wait \
	write write_soft write_backpressure write_length write_reset random_write \
	rebuild rebuild_members rebuild_erased rebuild_retries rebuild_mismatch rebuild_registers \
	rebuild_history rebuild_disabled
TB_Z512_TESTS := end_to_end throughput latency_short write_throughput
TB_BARE_TESTS := clean registers soft valley history soft_fault stats meet_registers meet_stats meet_reset

# rebuild meetings
TB_Z64_TESTS += rebuild_slots rebuild_kill rebuild_reset rebuild_grant rebuild_order \
	random_rebuild start_wait_rebuild sweep_wait_rebuild rebuild_fail_kill
TB_Z512_TESTS += rebuild_latency

# resets in a min-sum decode
TB_Z64_TESTS += min_sum_reset
TB_BARE_TESTS += min_sum_reset
TB_Z512_TESTS += min_sum_reset

# offset history after a kill
TB_Z64_TESTS += history_cancel history_timeout

TESTS += tb_selftest $(addprefix tb_,$(TB_Z64_TESTS)) $(addsuffix _z512,$(addprefix tb_,$(TB_Z512_TESTS))) \
	$(addsuffix _bare,$(addprefix tb_,$(TB_BARE_TESTS)))
TEST_BUILDS_FIRST += $(TB_Z64)/Vtvn_tb_top $(TB_Z512)/Vtvn_tb_top $(TB_BARE)/Vtvn_tb_top
TEST_BUILDS += $(TB_BUILD)/selftest/Vtvn_tb_selftest
TEST_SOURCES += $(TB_CODE_HEADER)

# fixed seed of each test
TB_SEED_clean := 11
TB_SEED_erased := 12
TB_SEED_hard := 13
TB_SEED_retry := 14
TB_SEED_uncorrectable := 15
TB_SEED_budget_zero := 16
TB_SEED_cancel := 17
TB_SEED_timeout := 18
TB_SEED_tag_reuse := 19
TB_SEED_flash_errors := 20
TB_SEED_bad_commands := 21
TB_SEED_budget_edges := 22
TB_SEED_reset := 23
TB_SEED_registers := 24
TB_SEED_interrupt := 25
TB_SEED_random := 26
TB_SEED_end_to_end := 27
TB_SEED_throughput := 28
TB_SEED_latency := 29
TB_SEED_latency_short := 29
TB_ARGS_latency_short := +count=300

TB_SEED_soft := 30
TB_SEED_valley := 31
TB_SEED_valley_flat := 32
TB_SEED_history := 33
TB_SEED_soft_cancel := 34
TB_SEED_sweep_cancel := 35
TB_SEED_soft_fault := 36
TB_SEED_llr_saturate := 37
TB_SEED_soft_preempt := 38
TB_SEED_soft_iter_limit := 39
TB_SEED_soft_backpressure := 40
TB_SEED_soft_reset := 41
TB_SEED_stats := 42
TB_SEED_random_soft := 43
TB_SEED_idle_write := 44
TB_SEED_soft_kill := 45
TB_SEED_stress := 60
TB_SEED_stress_soft := 61
TB_SEED_stress_reset := 62

TB_SEED_meet_commands := 70
TB_SEED_meet_cancel := 71
TB_SEED_meet_bursts := 72
TB_SEED_meet_irq := 73
TB_SEED_meet_registers := 74
TB_SEED_meet_stats := 75
TB_SEED_meet_soft_wait := 76
TB_SEED_meet_reset := 77
TB_SEED_meet_id_reuse := 78
TB_SEED_meet_reserved := 79
TB_SEED_spec_counter_delay := 80
TB_SEED_spec_cancel_delay := 81
TB_SEED_spec_wait_tier := 82
TB_SEED_spec_unknown_errors := 83
TB_SEED_spec_id_lookup := 84
TB_SEED_start_wait := 85

TB_SEED_stress_reset_pulse := 86
TB_SEED_soft_priority := 87
TB_SEED_sweep_wait := 88

TB_SEED_write := 90
TB_SEED_write_soft := 91
TB_SEED_write_backpressure := 92
TB_SEED_write_length := 93
TB_SEED_write_reset := 94
TB_SEED_random_write := 95
TB_SEED_write_throughput := 96

TB_SEED_rebuild := 110
TB_SEED_rebuild_members := 111
TB_SEED_rebuild_erased := 112
TB_SEED_rebuild_retries := 113
TB_SEED_rebuild_mismatch := 114
TB_SEED_rebuild_registers := 115
TB_SEED_rebuild_history := 116
TB_SEED_rebuild_disabled := 117

TB_SEED_rebuild_slots := 130
TB_SEED_rebuild_kill := 131
TB_SEED_rebuild_reset := 132
TB_SEED_rebuild_grant := 133
TB_SEED_rebuild_order := 134
TB_SEED_random_rebuild := 135
TB_SEED_start_wait_rebuild := 136
TB_SEED_sweep_wait_rebuild := 137
TB_SEED_rebuild_latency := 138
TB_SEED_rebuild_fail_kill := 139
TB_SEED_rebuild_time := 140
TB_SEED_min_sum_reset := 141
TB_SEED_history_cancel := 141
TB_SEED_history_timeout := 142

$(TB_CODE_HEADER): rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/tvn_code.py $< $@

# runs one test binary, keeps its log, and passes only on a zero exit and a PASS line; the
# short latency run is the latency test with fewer samples
define tb_run
	@mkdir -p $(TB_BUILD)
	@$(1) +test=$(patsubst %_short,%,$(2)) +seed=$(TB_SEED_$(2)) +verilator+rand+reset+2 \
		+verilator+seed+$(TB_SEED_$(2)) $(3) >$(TB_BUILD)/$(2)$(4).log 2>&1; status=$$?; \
		cat $(TB_BUILD)/$(2)$(4).log; \
		test $$status -eq 0 && grep -q "tb $(patsubst %_short,%,$(2)): PASS" $(TB_BUILD)/$(2)$(4).log
endef

$(TB_BUILD)/selftest/Vtvn_tb_selftest: $(TB_SOURCES) $(TB_INCLUDES) dv/tb/tvn_tb_selftest.sv $(TB_MODEL_C) $(TB_MODEL_SV) \
		$(TB_CODE_HEADER)
	@mkdir -p $(TB_BUILD)/selftest
	$(TB_VERILATOR) --Mdir $(TB_BUILD)/selftest --top-module tvn_tb_selftest -GZ=64 \
		rtl/common/tvn_pkg.sv $(TB_MODEL_SV) $(TB_SOURCES) dv/tb/tvn_tb_selftest.sv $(TB_MODEL_C) \
		>$(TB_BUILD)/selftest.build.log 2>&1 || (tail -n 30 $(TB_BUILD)/selftest.build.log; exit 1)

# a missing top file list fails the build
$(TB_BARE)/Vtvn_tb_top: $(TB_TOP_LIST) $(TB_SOURCES) $(TB_INCLUDES) dv/tb/tvn_tb_top.sv $(TB_MODEL_C) \
		$(TB_MODEL_SV) $(TB_CODE_HEADER) $(wildcard rtl/*/*.sv)
	@mkdir -p $(TB_BARE) $(TB_BUILD)
	$(TB_VERILATOR) --Mdir $(TB_BARE) --top-module tvn_tb_top -GZ=64 $(TB_BARE_OPTIONS) -f $(TB_TOP_LIST) \
		$(TB_MODEL_SV) $(TB_SOURCES) dv/tb/tvn_tb_top.sv $(TB_MODEL_C) \
		>$(TB_BUILD)/bare.build.log 2>&1 || (tail -n 40 $(TB_BUILD)/bare.build.log; exit 1)

$(TB_Z512)/Vtvn_tb_top: $(TB_TOP_LIST) $(TB_SOURCES) $(TB_INCLUDES) dv/tb/tvn_tb_top.sv $(TB_MODEL_C) \
		$(TB_MODEL_SV) $(TB_CODE_HEADER) $(wildcard rtl/*/*.sv)
	@mkdir -p $(TB_Z512) $(TB_BUILD)
	$(TB_VERILATOR) --Mdir $(TB_Z512) --top-module tvn_tb_top -GZ=512 $(TB_OPTIONS) -f $(TB_TOP_LIST) \
		$(TB_MODEL_SV) $(TB_SOURCES) dv/tb/tvn_tb_top.sv $(TB_MODEL_C) \
		>$(TB_BUILD)/z512.build.log 2>&1 || (tail -n 40 $(TB_BUILD)/z512.build.log; exit 1)

.PHONY: test-tb_selftest $(addprefix test-tb_,$(TB_Z64_TESTS)) \
	$(addsuffix _z512,$(addprefix test-tb_,$(TB_Z512_TESTS))) test-tb_latency_z512 \
	test-tb_rebuild_time_z512 $(addsuffix _bare,$(addprefix test-tb_,$(TB_BARE_TESTS)))

test-tb_selftest: $(TB_BUILD)/selftest/Vtvn_tb_selftest
	@$(TB_BUILD)/selftest/Vtvn_tb_selftest +verilator+rand+reset+2 >$(TB_BUILD)/selftest.log 2>&1; \
		status=$$?; cat $(TB_BUILD)/selftest.log; \
		test $$status -eq 0 && grep -q "selftest: PASS" $(TB_BUILD)/selftest.log

$(addprefix test-tb_,$(TB_Z64_TESTS)): test-tb_%: $(COV_RUN)/%.result
	@cat $(COV_RUN)/$*.log; grep -qx pass $<

$(addsuffix _bare,$(addprefix test-tb_,$(TB_BARE_TESTS))): test-tb_%_bare: $(TB_BARE)/Vtvn_tb_top
	$(call tb_run,$(TB_BARE)/Vtvn_tb_top,$*,,_bare)

$(addsuffix _z512,$(addprefix test-tb_,$(TB_Z512_TESTS))): test-tb_%_z512: $(TB_Z512)/Vtvn_tb_top
	$(call tb_run,$(TB_Z512)/Vtvn_tb_top,$*,+max_cycles=20000000 $(TB_ARGS_$*),_z512)

# at least 10,000 hard codewords beside soft decodes, run by hand outside the CI budget
test-tb_latency_z512: $(TB_Z512)/Vtvn_tb_top
	$(call tb_run,$(TB_Z512)/Vtvn_tb_top,latency,+max_cycles=400000000 +count=10000,_z512)

# rebuild time of stripes of 2 to 32 members, one at a time, run by hand outside the CI budget
test-tb_rebuild_time_z512: $(TB_Z512)/Vtvn_tb_top
	$(call tb_run,$(TB_Z512)/Vtvn_tb_top,rebuild_time,+max_cycles=20000000,_z512)

# top-level tests on a range of seeds, run by hand outside the CI budget
# One run of <test>_<seed> in folder $(1) with the extra plusargs $(2). Each run names its
# own coverage file and deletes it, because runs side by side would otherwise write one
# coverage.dat beside the binary.
define tb_seed_result
@mkdir -p $(1)
@seed=$(lastword $(subst _, ,$*)); test=$(patsubst %_$(lastword $(subst _, ,$*)),%,$*); \
 start=$$(date +%s); \
 $< +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(2) \
	+verilator+coverage+file+$(1)/$*.dat >$(1)/$*.log 2>&1; status=$$?; \
 rm -f $(1)/$*.dat; \
 if [ $$status -eq 0 ] && grep -q "tb $$test: PASS" $(1)/$*.log; then verdict=pass; \
 else verdict=fail; fi; \
 echo "tb $$test seed $$seed: $$verdict in $$(($$(date +%s) - start)) s"; echo $$verdict >$@
endef

# all runs $(1) side by side, then their tally
define tb_seed_tally
@rm -f $(1)
+@$(MAKE) --no-print-directory -k -j$(JOBS) $(1); \
 passed=0; failed=0; \
 for result in $(1); do \
	if grep -qx pass $$result 2>/dev/null; then passed=$$((passed + 1)); \
	else failed=$$((failed + 1)); fi; \
 done; \
 echo "$$passed passed, $$failed failed"; test $$failed -eq 0
endef

# the stress tests in aggressive mode
STRESS_TESTS := stress stress_soft stress_reset
STRESS_SEEDS ?= $(shell seq 201 215)
STRESS_RUN := $(TB_BUILD)/stress_aggressive
STRESS_RESULTS := $(foreach test,$(STRESS_TESTS),$(foreach seed,$(STRESS_SEEDS),$(STRESS_RUN)/$(test)_$(seed).result))

$(STRESS_RUN)/%.result: $(COV_Z64)/Vtvn_tb_top
	$(call tb_seed_result,$(STRESS_RUN),+stress_aggressive=1)

.PHONY: test-tb_stress_aggressive

test-tb_stress_aggressive: $(COV_Z64)/Vtvn_tb_top
	$(call tb_seed_tally,$(STRESS_RESULTS))

# the other random top-level tests
SEED_TESTS ?= random random_soft
SEEDS ?= $(shell seq 301 320)
SEED_RUN := $(TB_BUILD)/seeds
SEED_RESULTS := $(foreach test,$(SEED_TESTS),$(foreach seed,$(SEEDS),$(SEED_RUN)/$(test)_$(seed).result))

$(SEED_RUN)/%.result: $(COV_Z64)/Vtvn_tb_top
	$(call tb_seed_result,$(SEED_RUN),)

.PHONY: test-tb_seeds

test-tb_seeds: $(COV_Z64)/Vtvn_tb_top
	$(call tb_seed_tally,$(SEED_RESULTS))
