LINT_FILES_SEQ := \
	rtl/seq/tvn_seq_pkg.sv \
	rtl/seq/tvn_seq_retry_table.sv \
	rtl/seq/tvn_seq_job_queue.sv \
	rtl/seq/tvn_seq_reserve.sv \
	rtl/seq/tvn_seq_issue.sv \
	rtl/seq/tvn_seq_ladder.sv \
	rtl/seq/tvn_seq_history.sv \
	rtl/seq/tvn_seq_arbiter.sv \
	rtl/seq/tvn_seq_records.sv \
	rtl/seq/tvn_seq.sv

CHECK_FILES_SEQ := rtl/seq/tvn_seq_checker.sv

SEQ_SIM_FILES := \
	rtl/common/tvn_pkg.sv \
	rtl/common/tvn_macro_pkg.sv \
	rtl/common/tvn_start_if.sv \
	rtl/common/tvn_outcome_if.sv \
	rtl/common/tvn_read_alloc_if.sv \
	rtl/common/tvn_read_done_if.sv \
	rtl/common/tvn_job_if.sv \
	rtl/common/tvn_decode_result_if.sv \
	rtl/common/tvn_crc_result_if.sv \
	rtl/common/tvn_committed_if.sv \
	rtl/common/tvn_soft_reserve_if.sv \
	rtl/common/tvn_sweep_if.sv \
	rtl/common/tvn_history_if.sv \
	rtl/common/tvn_kill_if.sv \
	rtl/common/tvn_config_if.sv \
	rtl/common/tvn_table_if.sv \
	rtl/common/tvn_rbd_reserve_if.sv \
	rtl/common/tvn_peer_if.sv \
	rtl/common/tvn_event_if.sv \
	rtl/common/tvn_fifo.sv \
	rtl/common/tvn_regfile_macro.sv \
	rtl/common/tvn_ram_1r1w.sv \
	rtl/common/tvn_ram_row_select.sv \
	rtl/common/tvn_keep_copy.sv \
	$(wildcard rtl/macros/fakeregfile_*.sv) \
	$(LINT_FILES_SEQ) \
	$(CHECK_FILES_SEQ) \
	rtl/seq/tvn_seq_bind.sv \
	dv/seq/tb_seq.sv

SEQ_SEEDS := 1 2 3

# one build with the read-level tracker, one without
SEQ_BUILDS := tracker no_tracker
SEQ_TRACKER_tracker := 1
SEQ_TRACKER_no_tracker := 0

TESTS += seq_unit
TEST_BUILDS += $(foreach build,$(SEQ_BUILDS),$(BUILD)/seq/$(build)/Vtb_seq)

$(BUILD)/seq/%/Vtb_seq: $(SEQ_SIM_FILES)
	@mkdir -p $(BUILD)/seq/$*
	$(VERILATOR_BUILD) --binary --timing --assert $(VERILATOR_JOBS) -O2 -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
		--x-assign unique --x-initial unique -GEnableTracker=$(SEQ_TRACKER_$*) \
		--top-module tb_seq --Mdir $(BUILD)/seq/$*/obj -o ../Vtb_seq $(SEQ_SIM_FILES) \
		> $(BUILD)/seq/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/seq/$*/build.log; exit 1; }

.PHONY: test-seq_unit
test-seq_unit: $(foreach build,$(SEQ_BUILDS),$(BUILD)/seq/$(build)/Vtb_seq)
	@for build in $(SEQ_BUILDS); do for seed in $(SEQ_SEEDS); do \
		log=$(BUILD)/seq/$$build/seed$$seed.log; \
		$(BUILD)/seq/$$build/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			> $$log 2>&1; \
		cat $$log; \
		grep -q "^PASS tb_seq" $$log || exit 1; \
	done; done
