# unit-by-unit layout at Z = 64, outside CI
PNR_Z := 64
PNR_ALL_UNITS := tvn_llr tvn_regs tvn_stats tvn_asm tvn_trk tvn_ctx tvn_syn tvn_out tvn_seq tvn_sched tvn_ms
UNITS ?= $(PNR_ALL_UNITS)

# The min-sum core has 71,663 cells at Z = 64, past the 40,000 that one layout takes.
# At Z = 32 it has 61,677, the fewest of any size, since below that its RAMs go to flops.
PNR_Z_tvn_ms := 32
pnr_size = $(or $(PNR_Z_$(1)),$(PNR_Z))
pnr_folder = $(BUILD)/flow_z$(call pnr_size,$(1))_$(1)
PNR_OWN_SIZE_TOPS := $(foreach unit,$(PNR_ALL_UNITS),$(if $(PNR_Z_$(unit)),$(call pnr_folder,$(unit))/top.sv))

# size and unit of a folder stem such as 64_tvn_llr
stem_size = $(firstword $(subst _, ,$(1)))
stem_unit = $(patsubst $(call stem_size,$(1))_%,%,$(1))

PNR_CORES ?= 4
PNR_NICE ?= 10
PNR_BUILD := $(BUILD)/pnr
PNR_PORTS := $(PNR_BUILD)/ports_z$(PNR_Z).txt
PNR_RTL := $(shell grep -v '^-' rtl/tvn_top.f)

.PHONY: pnr-units pnr-force
.PRECIOUS: $(BUILD)/flow_z$(PNR_Z)_%/top.sv $(PNR_BUILD)/unit_ports_z%.txt

# the ports of every unit instance at the layout size, as Yosys flattens their interfaces
# two layouts started side by side may both write this file, so each writes its own
# temporary copy and renames it
$(PNR_PORTS): $(PNR_RTL) $(wildcard rtl/macros/*.sv)
	@mkdir -p $(@D)
	@yosys -q -l $(PNR_BUILD)/ports.$$$$.log -p "read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions \
		--top tvn_top -G Z=$(PNR_Z) $(PNR_RTL) $(wildcard rtl/macros/*.sv); \
		tee -q -o $@.$$$$.tmp portlist $(foreach unit,$(PNR_ALL_UNITS),$(unit)\$$*)" >/dev/null && \
	 mv $(PNR_BUILD)/ports.$$$$.log $(PNR_BUILD)/ports.log && mv $@.$$$$.tmp $@

$(BUILD)/flow_z$(PNR_Z)_%/top.sv: $(PNR_PORTS) syn/unit_top.py rtl/top/tvn_top.sv
	@mkdir -p $(@D)
	@$(PYTHON) syn/unit_top.py --unit $* --top rtl/top/tvn_top.sv --ports $(PNR_PORTS) \
		--param Z=$(PNR_Z) --output $@

# A unit laid out at a size of its own takes its ports from a shell that holds only the
# unit and its interfaces, because tvn_syn stops the elaboration of tvn_top below Z = 64.
$(PNR_BUILD)/unit_ports_z%.txt: $(PNR_RTL) $(wildcard rtl/macros/*.sv) syn/unit_top.py rtl/top/tvn_top.sv
	@mkdir -p $(@D)
	@$(PYTHON) syn/unit_top.py --unit $(call stem_unit,$*) --top rtl/top/tvn_top.sv --shell \
		--param Z=$(call stem_size,$*) --output $(PNR_BUILD)/shell_z$*.sv
	@yosys -q -l $(PNR_BUILD)/unit_ports_z$*.log -p "read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions \
		--top $(call stem_unit,$*)_shell $(PNR_RTL) $(wildcard rtl/macros/*.sv) $(PNR_BUILD)/shell_z$*.sv; \
		tee -q -o $@.tmp portlist $(call stem_unit,$*)\$$*" >/dev/null && mv $@.tmp $@

$(PNR_OWN_SIZE_TOPS): $(BUILD)/flow_z%/top.sv: $(PNR_BUILD)/unit_ports_z%.txt syn/unit_top.py rtl/top/tvn_top.sv
	@mkdir -p $(@D)
	@$(PYTHON) syn/unit_top.py --unit $(call stem_unit,$*) --top rtl/top/tvn_top.sv --ports $< \
		--param Z=$(call stem_size,$*) --output $@

# the stock flow to the final report, then one line of figures
# the flow is rerun every time and redoes only stale steps
# The flow runs at niceness PNR_NICE whether or not make was started under nice.
# A second nice on top of "nice make pnr" put every flow step at 19, below the
# other builds of the machine, and the router then got a small share of its cores.
PNR_LAYOUT = start=$$(date +%s); step=$$(( $(PNR_NICE) - $$(nice) )); \
	/usr/bin/time -f "%M" -o $(@D)/peak_kb.txt nice -n $$(( step > 0 ? step : 0 )) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(@D) FLOW_VARIANT=z$(call stem_size,$*) \
		Z=$(call stem_size,$*) UNIT=$(call stem_unit,$*) UNIT_TOP=$(CURDIR)/$< NUM_CORES=$(PNR_CORES) finish >$(@D)/flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) >$(@D)/seconds.txt; \
	$(PYTHON) syn/pnr_summary.py --unit $(call stem_unit,$*) --size $(call stem_size,$*) --flow $(CURDIR)/$(@D) \
		--status $$status >$@.tmp; \
	mv $@.tmp $@

# Make runs a line that names $(MAKE) even under make -n, so the flow line names it
# only through PNR_LAYOUT, and in a real run a "+" marks it as recursive to hand the
# flow the job server.
$(BUILD)/flow_z%/summary.txt: $(BUILD)/flow_z%/top.sv syn/config.mk syn/constraint.sdc syn/pnr_report.tcl pnr-force
	@echo "layout $(call stem_unit,$*) at Z = $(call stem_size,$*), log in $(@D)/flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_LAYOUT)
else
	@$(PNR_LAYOUT)
endif

pnr-force:

PNR_SUMMARIES = $(foreach unit,$(UNITS),$(unit)=$(call pnr_folder,$(unit))/summary.txt)

pnr-units: $(foreach unit,$(UNITS),$(call pnr_folder,$(unit))/summary.txt)
	@$(PYTHON) syn/pnr_summary.py --table $(PNR_SUMMARIES)

# the table of the layouts already run, a unit without a summary failing
.PHONY: pnr-summary
pnr-summary:
	@$(PYTHON) syn/pnr_summary.py --table $(PNR_SUMMARIES)

# the whole block at Z = 64 to synthesis and floorplan timing, too large to lay out
.PHONY: pnr-block-synth
pnr-block-synth:
	nice $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/flow_z$(PNR_Z) \
		FLOW_VARIANT=z$(PNR_Z) Z=$(PNR_Z) NUM_CORES=$(PNR_CORES) synth floorplan
