COV_Z64 := $(BUILD)/cov_z64
COV_RUN := $(COV_Z64)/run
COV_JOBS ?= $(JOBS)

COV_SOURCES := dv/coverage/tvn_top_cover.sv dv/coverage/tvn_top_cover_bind.sv
# a run that names no data file writes it beside the binary
COV_MAIN := dv/coverage/tvn_cover_main.cpp
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TB_FILES := rtl/tvn_top_sim.f rtl/tvn_top.f rtl/tvn_checkers.f $(wildcard dv/tb/*.sv dv/tb/*.svh) \
	dv/model/tvn_model.c dv/model/tvn_model_dpi.c dv/model/tvn_model_dpi_pkg.sv

# the fast path's optimization reaches only the hot code, because the cold code holds the
# coverage setup, one routine of thousands of lines that takes minutes to optimize
COV_VERILATOR := $(VERILATOR_BUILD) --cc --exe --build --timing --assert $(VERILATOR_JOBS) -O1 --x-assign unique --x-initial unique \
	--coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) \
	--timescale 1ns/1ps -Idv/tb -CFLAGS "-I$(abspath dv/model) -I$(abspath $(COV_Z64)/include)"

TEST_SOURCES += $(COV_Z64)/include/tvn_code.h

$(COV_Z64)/include/tvn_code.h: rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/tvn_code.py $< $@

# the one Z = 64 top-level build: make test and make coverage both run it
# tb.mk is read after this file, so its variables are used in recipes only
$(COV_Z64)/Vtvn_tb_top: $(COV_TB_FILES) $(COV_Z64)/include/tvn_code.h $(COV_SOURCES) $(COV_MAIN) $(wildcard rtl/*/*.sv)
	@mkdir -p $(COV_Z64)
	$(COV_VERILATOR) --Mdir $(COV_Z64) --top-module tvn_tb_top -GZ=64 -GEnableBitFlip=1 -f $(TB_TOP_LIST) \
		$(COV_SOURCES) $(TB_MODEL_SV) $(TB_SOURCES) dv/tb/tvn_tb_top.sv $(TB_MODEL_C) $(COV_MAIN) \
		>$(COV_Z64)/build.log 2>&1 || (tail -n 40 $(COV_Z64)/build.log; exit 1)

# One run of a test gives its verdict to make test and its data to make coverage.
# A failed run keeps its verdict until the build changes, and its data is dropped.
$(COV_RUN)/%.result: $(COV_Z64)/Vtvn_tb_top
	@mkdir -p $(COV_RUN)
	@rm -f $(COV_RUN)/$*.dat
	@$< +test=$* +seed=$(TB_SEED_$*) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_$*) \
		+verilator+coverage+file+$(COV_RUN)/$*.dat >$(COV_RUN)/$*.log 2>&1; status=$$?; \
	 if [ $$status -eq 0 ] && grep -q "tb $*: PASS" $(COV_RUN)/$*.log; then echo pass; \
	 else rm -f $(COV_RUN)/$*.dat; echo fail; fi >$@

# a test in KNOWN_FAILS fails for a listed known issue, so it gives no data and is left out
COV_KNOWN = $(filter $(patsubst tb_%,%,$(KNOWN_FAILS)),$(TB_Z64_TESTS))
COV_TESTS = $(filter-out $(COV_KNOWN),$(TB_Z64_TESTS))
COV_RESULTS = $(addprefix $(COV_RUN)/,$(addsuffix .result,$(COV_TESTS)))

.PHONY: coverage

# every test runs to the end, so a failing test is listed as missing data
# instead of stopping the others; a test in KNOWN_FAILS gives no data and is not missed
coverage:
	@$(MAKE) -s --no-print-directory -j$(COV_JOBS) $(COV_RESULTS)
	@missing=""; \
	 for test in $(COV_TESTS); do \
		if grep -qx pass $(COV_RUN)/$$test.result; then echo "tb $$test: PASS"; \
		elif echo " $(KNOWN_FAILS) " | grep -q " tb_$$test "; then echo "tb $$test: KNOWN FAIL"; \
		else echo "tb $$test: FAIL"; missing="$$missing --missing $$test"; fi; \
	 done; \
	 for test in $(COV_KNOWN); do echo "tb $$test: known failure, left out"; done; \
	 verilator_coverage --write $(COV_Z64)/merged.dat $(COV_RUN)/*.dat && \
	 rm -rf $(COV_Z64)/annotated && \
	 verilator_coverage --annotate $(COV_Z64)/annotated --annotate-min 1 $(COV_Z64)/merged.dat >/dev/null && \
	 $(PYTHON) scripts/coverage.py $(COV_Z64)/merged.dat --exclusions $(COV_EXCLUSIONS) \
		--cover-module dv/coverage/tvn_top_cover.sv $$missing
