# build folders live under build/, one per unit or test
BUILD ?= build
PYTHON ?= python3
export TMPDIR ?= /tmp

TESTS :=
LINT_BUILDS :=

-include mk/*.mk

.PHONY: test test-prep lint elab model synth pnr clean
# tests that fail for a reason in the README's known issues
KNOWN_FAILS :=

# builds shared by several tests are made first, so the tests can run side by side
test-prep: $(TB_Z64)/Vtvn_tb_top $(TB_Z512)/Vtvn_tb_top $(MODEL_LIB)

test:
	@mkdir -p $(BUILD) && $(MAKE) --no-print-directory -j2 test-prep >$(BUILD)/test-prep.log 2>&1 || \
	  { tail -n 40 $(BUILD)/test-prep.log; echo "0 passed, 1 failed"; exit 1; }
	@KNOWN_FAILS="$(KNOWN_FAILS)" bash scripts/run_tests.sh $(TESTS)

# lint every shipped build: with and without the bit-flipping decoder, at both circulant sizes
LINT_SIZES := 64 512
VERILATOR_LINT = verilator --lint-only -Wall --top-module tvn_top lint/waivers.vlt

lint:
	@for z in $(LINT_SIZES); do for bf in 0 1; do \
	  echo "verilator -Wall Z=$$z EnableBitFlip=$$bf"; \
	  $(VERILATOR_LINT) -GZ=$$z -GEnableBitFlip=$$bf -f rtl/tvn_top.f -f rtl/tvn_checkers.f \
	    $(wildcard rtl/macros/*.sv) || exit 1; \
	  echo "slang Z=$$z EnableBitFlip=$$bf"; \
	  slang -q -G Z=$$z -G EnableBitFlip=$$bf --top tvn_top -f rtl/tvn_top.f -f rtl/tvn_checkers.f \
	    $(wildcard rtl/macros/*.sv) || exit 1; \
	done; done
	@echo "lint: clean"

# the Z = 512 read takes Yosys over ten minutes, so CI elaborates at Z = 64;
# make elab ELAB_SIZES="64 512" reads both
ELAB_SIZES ?= 64
elab:
	@for z in $(ELAB_SIZES); do bash scripts/elab.sh $$z || exit 1; done

# protocol models, outside CI
MODELS := tvn_protocol tvn_seq_pipeline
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

synth:
	$(call FLOW_MAKE,512) synth
	$(call FLOW_MAKE,512) floorplan

pnr:
	$(call FLOW_MAKE,64)

clean:
	rm -rf $(BUILD)
