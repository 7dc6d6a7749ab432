FORMAL_BUILD := $(BUILD)/formal
FORMAL_DIR := dv/formal

# each proof is <sby file>-<task>
FORMAL_PROOFS := \
	tvn_fifo-depth1 \
	tvn_fifo-depth3 \
	tvn_fifo-depth4 \
	tvn_fifo-depth32 \
	tvn_sched-prove \
	tvn_sched-cover \
	tvn_ctx_tracker-prove \
	tvn_ctx_tracker-cover \
	tvn_ctx-prove \
	tvn_ctx-cover \
	tvn_bf_popcount-w64 \
	tvn_bf_popcount-w128 \
	tvn_bf_popcount-w576 \
	tvn_stats-prove \
	tvn_stats-cover \
	tvn_stats_carry-prove \
	tvn_regs-prove \
	tvn_regs-cover \
	tvn_enc-prove \
	tvn_enc-cover \
	tvn_rbd-prove tvn_rbd-cover

FORMAL_TIMEOUT := 600

.PHONY: formal formal-run

formal:
	@rm -f $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -k -j$(JOBS) formal-run || true
	@status=0; \
	 for proof in $(FORMAL_PROOFS); do \
		if [ -f $(FORMAL_BUILD)/$$proof.result ]; then cat $(FORMAL_BUILD)/$$proof.result; \
		else echo "FAIL $$proof (no result)"; fi; \
		grep -q '^PASS' $(FORMAL_BUILD)/$$proof.result 2>/dev/null || status=1; \
	 done; \
	 passed=$$(cat $(FORMAL_BUILD)/*.result 2>/dev/null | grep -c '^PASS'); \
	 echo "formal: $$passed of $(words $(FORMAL_PROOFS)) proofs passed"; \
	 exit $$status

formal-run: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS)))

# an undecided or timed-out proof is reported as a failure
$(FORMAL_BUILD)/%.result:
	@mkdir -p $(FORMAL_BUILD)
	@file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	 work=$(abspath $(FORMAL_BUILD))/$*; \
	 cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
		sby -f -d $$work $$file.sby $$task >$$work.log 2>&1; \
	 verdict=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	 mode=$$(awk '$$1 == "mode" {print $$2}' $$work/config.sby 2>/dev/null); \
	 depth=$$(awk '$$1 == "depth" {print $$2}' $$work/config.sby 2>/dev/null); \
	 case "$$mode" in prove) how="k-induction, depth $$depth";; bmc) how="bounded, depth $$depth";; \
		*) how="$$mode, depth $$depth";; esac; \
	 if [ "$$verdict" = PASS ]; then echo "PASS $$file $$task ($$how)"; \
	 else echo "FAIL $$file $$task ($$how, $${verdict:-no verdict}, see $$work.log)"; fi >$(CURDIR)/$@
