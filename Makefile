# build folders live under build/, one per unit or test
BUILD ?= build
PYTHON ?= python3
export TMPDIR ?= /tmp

TESTS :=
LINT_BUILDS :=

-include mk/*.mk

.PHONY: test lint elab model ber synth pnr clean
test:
	@bash scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)
