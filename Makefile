# build folders live under build/, one per unit or test
BUILD ?= build
PYTHON ?= python3
export TMPDIR ?= /tmp

TESTS :=
LINT_BUILDS :=
# every binary and library that a test in TESTS runs, each mk file adding its own, the
# longest of them, which start first, and the generated sources that the builds read
TEST_BUILDS =
TEST_BUILDS_FIRST =
TEST_SOURCES =

# cores that one make run uses; a Verilator build under a make job server takes its
# compile jobs from that server and ignores --build-jobs
JOBS ?= $(shell nproc)
# The count of output groups is pinned, so that a model compiles alike on any machine and a
# rebuild with one changed file finds the other units in the compiler cache. With Verilator 5.052
# the sequencer model came out as the same 60 C++ files, each its own compile unit, with
# --output-groups 0 or 8 and with --build-jobs 8 alone.
VERILATOR_JOBS := --build-jobs $(JOBS) --verilate-jobs 1 --output-groups 8

# Every simulation model, see scripts/verilate.sh. The fast path compiles at -Og. Against -O1 it
# cut the processor time of the test builds by a third and raised that of the test runs by about
# a third, the Z = 512 runs most. Verilator's default -Os compiles slower than -O1.
VERILATOR_BUILD := bash scripts/verilate.sh -MAKEFLAGS OPT_FAST=-Og

# Compiler cache of the model builds, the mutant copies included. Paths under the tree are
# hashed relative to it, so that a copy of the tree hits the objects of the tree. The mutant
# runner names the cache of the tree on the command line of every copy. Objects are keyed on
# the checksum that scripts/objcache.sh writes beside each precompiled header, not on the
# header itself, whose bytes differ from one compile to the next.
ifneq ($(shell command -v ccache),)
export OBJCACHE := bash $(CURDIR)/scripts/objcache.sh
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros
export CCACHE_PCH_EXTSUM := true
endif

# an elaboration-time $error stops every simulation build, as it stops slang and Yosys
VERILATOR_ELAB_ERRORS := -Werror-USERERROR

-include mk/*.mk

.PHONY: test test-prep lint elab model synth pnr clean
# tests that fail for a reason in the README's known issues
KNOWN_FAILS :=

TESTS += review_table

.PHONY: list-tests test-review_table

list-tests:
	@echo $(TESTS)

# every row of every design review table names a test or run that exists and runs
test-review_table:
	@$(PYTHON) scripts/check_review.py

# Every build is made first under one job server, and then the tests run side by side,
# the longest first. A build that fails stops the run before any test. The generated
# sources come before a .WAIT, because make starts a build whose source is still being
# written only after every other build on the list.
test-prep: $(TEST_SOURCES) .WAIT $(TEST_BUILDS_FIRST) $(TEST_BUILDS)

# tests that run longest, started first so that they do not finish last
TEST_FIRST := ctx_unit ms_z512 tb_soft tb_uncorrectable tb_random_soft ms_z64 tb_retry sched_unit \
	tb_stats tb_latency_short_z512 tb_soft_bare tb_throughput_z512 tb_soft_cancel tb_valley

test:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-prep >$(BUILD)/test-prep.log 2>&1 || \
	  { grep -A 20 -m 5 "Error\|error:" $(BUILD)/test-prep.log | head -n 60; \
	    echo "test builds failed (see $(BUILD)/test-prep.log)"; echo "0 passed, 1 failed"; exit 1; }
	@KNOWN_FAILS="$(KNOWN_FAILS)" BUILD=$(BUILD) TEST_JOBS=$(JOBS) TEST_FIRST="$(TEST_FIRST)" \
	  bash scripts/run_tests.sh $(TESTS)

# every shipped build: all three options, none, and each one left out
# (EnableBitFlip, EnableTracker, EnableStats)
OPTIONS_all := 1 1 1
OPTIONS_none := 0 0 0
OPTIONS_no_bitflip := 0 1 1
OPTIONS_no_tracker := 1 0 1
OPTIONS_no_stats := 1 1 0
TOP_BUILDS := all none no_bitflip no_tracker no_stats
top_params = EnableBitFlip=$(word 1,$(OPTIONS_$(1))) EnableTracker=$(word 2,$(OPTIONS_$(1))) \
	EnableStats=$(word 3,$(OPTIONS_$(1)))

LINT_SIZES := 64 512
# every unit that make pnr lays out at a size of its own, behind its flat-port top
UNIT_SIZE_RUNS := $(foreach unit,$(PNR_ALL_UNITS),$(if $(PNR_Z_$(unit)),unit-z$(PNR_Z_$(unit))_$(unit)))
LINT_RUNS := $(foreach z,$(LINT_SIZES),$(foreach b,$(TOP_BUILDS),z$(z)-$(b))) $(UNIT_SIZE_RUNS) \
	$(LINT_UNIT_RUNS)
LINT_BUILD := $(BUILD)/lint
LINT_JOBS ?= $(words $(LINT_RUNS))
TOP_FILES := -f rtl/tvn_top.f -f rtl/tvn_checkers.f $(wildcard rtl/macros/*.sv)

.PHONY: lint lint-run elab elab-run

lint:
	@rm -f $(LINT_BUILD)/*.result
	@$(MAKE) --no-print-directory -k -j$(LINT_JOBS) lint-run || true
	@status=0; \
	 for run in $(LINT_RUNS); do \
		cat $(LINT_BUILD)/$$run.result 2>/dev/null || echo "FAIL lint $$run (no result)"; \
		grep -q '^PASS' $(LINT_BUILD)/$$run.result 2>/dev/null || status=1; \
	 done; \
	 passed=$$(cat $(LINT_BUILD)/*.result 2>/dev/null | grep -c '^PASS'); \
	 echo "lint: $$passed of $(words $(LINT_RUNS)) builds clean"; \
	 exit $$status

lint-run: $(addprefix $(LINT_BUILD)/,$(addsuffix .result,$(LINT_RUNS)))

# Verilator -Wall and slang on one build, z<size>-<build>
$(LINT_BUILD)/%.result:
	@mkdir -p $(LINT_BUILD)
	@z=$(subst z,,$(word 1,$(subst -, ,$*))); build=$(word 2,$(subst -, ,$*)); \
	 { verilator --lint-only -Wall --top-module tvn_top lint/waivers.vlt -GZ=$$z \
		$(addprefix -G,$(call top_params,$(word 2,$(subst -, ,$*)))) $(TOP_FILES) \
	   && slang -q -G Z=$$z $(foreach p,$(call top_params,$(word 2,$(subst -, ,$*))),-G $(p)) \
		--top tvn_top $(TOP_FILES); } >$(LINT_BUILD)/$*.log 2>&1; \
	 if [ $$? -eq 0 ]; then echo "PASS lint Z=$$z $$build"; \
	 else echo "FAIL lint Z=$$z $$build (see $(LINT_BUILD)/$*.log)"; sed 's/^/    /' $(LINT_BUILD)/$*.log | head -n 20; \
	 fi >$@

# The waivers of syn/unit_lint.vlt cover what a unit alone leaves unused, such as the
# configuration fields that other units read.
$(LINT_BUILD)/unit-z%.result: $(BUILD)/flow_z%/top.sv
	@mkdir -p $(LINT_BUILD)
	@z=$(call stem_size,$*); unit=$(call stem_unit,$*); \
	 { verilator --lint-only -Wall --top-module $${unit}_flat lint/waivers.vlt syn/unit_lint.vlt \
		$(TOP_FILES) $< \
	   && slang -q --top $${unit}_flat $(TOP_FILES) $<; } >$(LINT_BUILD)/unit-z$*.log 2>&1; \
	 if [ $$? -eq 0 ]; then echo "PASS lint Z=$$z $$unit alone"; \
	 else echo "FAIL lint Z=$$z $$unit alone (see $(LINT_BUILD)/unit-z$*.log)"; \
		sed 's/^/    /' $(LINT_BUILD)/unit-z$*.log | head -n 20; \
	 fi >$@

# the Z = 512 read takes Yosys over ten minutes, so CI elaborates at Z = 64;
# make elab ELAB_SIZES="64 512" reads both
ELAB_SIZES ?= 64
ELAB_RUNS = $(foreach z,$(ELAB_SIZES),$(foreach b,$(TOP_BUILDS),z$(z)-$(b))) $(UNIT_SIZE_RUNS)
ELAB_BUILD := $(BUILD)/elab
ELAB_JOBS ?= $(words $(ELAB_RUNS))

elab:
	@rm -f $(ELAB_BUILD)/*.result
	@$(MAKE) --no-print-directory -k -j$(ELAB_JOBS) elab-run || true
	@status=0; \
	 for run in $(ELAB_RUNS); do \
		cat $(ELAB_BUILD)/$$run.result 2>/dev/null || echo "FAIL elab $$run (no result)"; \
		grep -q '^PASS' $(ELAB_BUILD)/$$run.result 2>/dev/null || status=1; \
	 done; \
	 passed=$$(cat $(ELAB_BUILD)/*.result 2>/dev/null | grep -c '^PASS'); \
	 echo "elab: $$passed of $(words $(ELAB_RUNS)) builds clean"; \
	 exit $$status

elab-run: $(addprefix $(ELAB_BUILD)/,$(addsuffix .result,$(ELAB_RUNS)))

$(ELAB_BUILD)/%.result:
	@mkdir -p $(ELAB_BUILD)
	@bash scripts/elab.sh $(ELAB_BUILD) $* $(subst z,,$(word 1,$(subst -, ,$*))) \
		$(call top_params,$(word 2,$(subst -, ,$*))) >$@

# the checks of scripts/elab.sh on a unit top
ELAB_MACRO_LIBS := $(foreach lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib),read_liberty -lib $(lib);)
$(ELAB_BUILD)/unit-z%.result: $(BUILD)/flow_z%/top.sv
	@mkdir -p $(ELAB_BUILD)
	@z=$(call stem_size,$*); top=$(call stem_unit,$*)_flat; \
	 if yosys -q -l $(ELAB_BUILD)/unit-z$*.log -p "$(ELAB_MACRO_LIBS) \
		read_slang --top $$top $(PNR_RTL) $<; hierarchy -check -top $$top; proc; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; stat -top $$top" >/dev/null 2>&1; \
	 then echo "PASS elab Z=$$z $(call stem_unit,$*) alone (no latch, loop, undriven or multiply driven net)"; \
	 else echo "FAIL elab Z=$$z $(call stem_unit,$*) alone (see $(ELAB_BUILD)/unit-z$*.log)"; \
		grep -E "ERROR|Error|error:|Found and reported" $(ELAB_BUILD)/unit-z$*.log | head -n 10 | sed 's/^/    /'; \
	 fi >$@

# protocol models, outside CI
MODELS := tvn_protocol tvn_seq_pipeline tvn_rebuild
model: $(addprefix $(BUILD)/model-check/,$(addsuffix .ok,$(MODELS)))

$(BUILD)/model-check/%.ok: model/%.m
	@mkdir -p $(@D)
	rumur $< -o $(@D)/$*.c
	gcc -O2 -mcx16 -o $(@D)/$* $(@D)/$*.c -lpthread
	timeout 300 $(@D)/$* | tee $(@D)/$*.log | tail -n 6
	grep -q "No error found" $(@D)/$*.log
	touch $@

# layout flow, outside CI
FLOW_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(BUILD)/flow_z$(1) FLOW_VARIANT=z$(1) Z=$(1) NUM_CORES=$(shell nproc)

# Synthesis, then the data-path timing of the synthesized netlist at both corners from
# syn/timing.tcl. The floorplan's timing repair had not finished after 40 minutes at this size.
synth:
	$(call FLOW_MAKE,512) synth
	$(call FLOW_MAKE,512) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing \
		TIMING_STAGE=1_synth >$(BUILD)/synth_timing_z512.log
	@sed -n '/^== /,$$p' $(BUILD)/synth_timing_z512.log

# unit by unit, in mk/pnr.mk
pnr: pnr-units

clean:
	rm -rf $(BUILD)

# the product's front end, which rejects some faults that Verilator only warns about
SLANG_TOP := $(BUILD)/slang/tvn_top.ok
$(SLANG_TOP): $(wildcard rtl/*/*.sv) rtl/tvn_top.f rtl/tvn_checkers.f
	@mkdir -p $(@D)
	@slang -q --top tvn_top $(TOP_FILES) && touch $@

# every task of one proof file, as a test of the mutant table
test-formal-%:
	@rm -f $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(filter $*-%,$(FORMAL_PROOFS))))
	@$(MAKE) --no-print-directory $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(filter $*-%,$(FORMAL_PROOFS))))
	@cat $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(filter $*-%,$(FORMAL_PROOFS))))
	@! grep -L '^PASS' $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(filter $*-%,$(FORMAL_PROOFS)))) | grep -q .

# Builds of each test the mutant table names. The runner makes them before the test,
# so a mutant that does not build is told apart from one that is killed.
MUTANT_BUILDS_bf_z64 = $(SLANG_TOP) $(BF_BUILD)/z64/Vtb_bf
MUTANT_BUILDS_ms_z64 = $(SLANG_TOP) $(MS_BUILD)/z64/Vtvn_ms_tb
MUTANT_BUILDS_ctx_unit_z64 = $(SLANG_TOP) $(CTX_BUILD)/z64/tb_ctx
MUTANT_BUILDS_seq_unit = $(SLANG_TOP) $(BUILD)/seq/tracker/Vtb_seq $(BUILD)/seq/no_tracker/Vtb_seq
MUTANT_BUILDS_syn_unit_z64 = $(SLANG_TOP) $(SYN_BUILD)/syn_unit_64/tb_syn
MUTANT_BUILDS_llr_unit = $(SLANG_TOP) $(SYN_BUILD)/llr_unit/tb_llr
MUTANT_BUILDS_out_unit_z64 = $(SLANG_TOP) $(OUT_BUILD)/out_z64/tb_out
MUTANT_BUILDS_regs_unit = $(SLANG_TOP) $(OUT_BUILD)/regs/tb_regs
MUTANT_BUILDS_sched_unit_z64 = $(SLANG_TOP) $(SCHED_BUILD)/sched_unit/tb_sched $(SCHED_BUILD)/sched_unit_bf/tb_sched
MUTANT_BUILDS_formal-tvn_bf_popcount = $(SLANG_TOP)
MUTANT_BUILDS_asm_z64 = $(SLANG_TOP) $(ASM_BUILD)/z64/tb_asm
MUTANT_BUILDS_stats_unit = $(SLANG_TOP) $(STATS_BINARIES)
MUTANT_BUILDS_enc_z64 = $(SLANG_TOP) $(ENC_BUILD)/z64/tb_enc
MUTANT_BUILDS_rbd_z64 = $(SLANG_TOP) $(RBD_BUILD)/z64/tb_rbd
# the top-level Z = 64 tests run on the one instrumented build of coverage.mk
MUTANT_BUILDS_tb_rebuild = $(SLANG_TOP) $(COV_Z64)/Vtvn_tb_top

# mutants that survive every test, each proved equal to the design by eqy, outside CI
.PHONY: mutant-proofs
mutant-proofs:
	@$(PYTHON) scripts/mutants.py prove

.SECONDEXPANSION:
build-%: $$(MUTANT_BUILDS_$$*)
	@test -n "$(MUTANT_BUILDS_$*)" || { echo "no build list for test $*"; exit 2; }
