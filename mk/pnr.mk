# unit-by-unit layout at Z = 64, outside CI
PNR_Z := 64
PNR_ALL_UNITS := tvn_llr tvn_regs tvn_stats tvn_asm tvn_trk tvn_ctx tvn_syn tvn_out tvn_seq tvn_sched tvn_ms tvn_enc tvn_rbd
UNITS ?= $(PNR_ALL_UNITS)

# The min-sum core has 72,388 cells at Z = 64, past the 40,000 that one layout takes.
# At Z = 32 its parts have 61,663, the fewest of any size, since below that its RAMs go to flops.
PNR_Z_tvn_ms := 32
pnr_size = $(or $(PNR_Z_$(1)),$(PNR_Z))
pnr_folder = $(BUILD)/flow_z$(call pnr_size,$(1))_$(1)
PNR_OWN_SIZE_TOPS := $(foreach unit,$(PNR_ALL_UNITS),$(if $(PNR_Z_$(unit)),$(call pnr_folder,$(unit))/top.sv))
# lint also reads the min-sum core alone at Z = 8, the smallest size its parameter check accepts
LINT_UNIT_RUNS := unit-z8_tvn_ms
LINT_UNIT_TOPS := $(patsubst unit-z%,$(BUILD)/flow_z%/top.sv,$(LINT_UNIT_RUNS))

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
		--param Z=$(PNR_Z) --output $@ --nets $(@D)/port_nets.tcl

# A unit laid out at a size of its own takes its ports from a shell that holds only the
# unit and its interfaces, because tvn_syn stops the elaboration of tvn_top below Z = 64.
$(PNR_BUILD)/unit_ports_z%.txt: $(PNR_RTL) $(wildcard rtl/macros/*.sv) syn/unit_top.py rtl/top/tvn_top.sv
	@mkdir -p $(@D)
	@$(PYTHON) syn/unit_top.py --unit $(call stem_unit,$*) --top rtl/top/tvn_top.sv --shell \
		--param Z=$(call stem_size,$*) --output $(PNR_BUILD)/shell_z$*.sv
	@yosys -q -l $(PNR_BUILD)/unit_ports_z$*.log -p "read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions \
		--top $(call stem_unit,$*)_shell $(PNR_RTL) $(wildcard rtl/macros/*.sv) $(PNR_BUILD)/shell_z$*.sv; \
		tee -q -o $@.tmp portlist $(call stem_unit,$*)\$$*" >/dev/null && mv $@.tmp $@

$(PNR_OWN_SIZE_TOPS) $(LINT_UNIT_TOPS): $(BUILD)/flow_z%/top.sv: $(PNR_BUILD)/unit_ports_z%.txt syn/unit_top.py rtl/top/tvn_top.sv
	@mkdir -p $(@D)
	@$(PYTHON) syn/unit_top.py --unit $(call stem_unit,$*) --top rtl/top/tvn_top.sv --ports $< \
		--param Z=$(call stem_size,$*) --output $@ --nets $(@D)/port_nets.tcl

# the stock flow to the final report, then one line of figures
# the flow is rerun every time and redoes only stale steps
# The flow runs at niceness PNR_NICE whether or not make was started under nice.
# A second nice on top of "nice make pnr" put every flow step at 19, below the
# other builds of the machine, and the router then got a small share of its cores.
PNR_LAYOUT = start=$$(date +%s); step=$$(( $(PNR_NICE) - $$(nice) )); \
	/usr/bin/time -f "%M" -o $(@D)/peak_kb.txt nice -n $$(( step > 0 ? step : 0 )) $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(@D) FLOW_VARIANT=z$(call stem_size,$*) \
		Z=$(call stem_size,$*) UNIT=$(call stem_unit,$*) UNIT_TOP=$(CURDIR)/$< NUM_CORES=$(PNR_CORES) finish >$(@D)/flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) >$(@D)/seconds.txt; \
	$(PYTHON) syn/pnr_summary.py --unit $(call stem_unit,$*) --size $(call stem_size,$*) --flow $(CURDIR)/$(@D) \
		--status $$status >$@.tmp; \
	mv $@.tmp $@

# Make runs a line that names $(MAKE) even under make -n, so the flow line names it
# only through PNR_LAYOUT, and in a real run a "+" marks it as recursive.
# The flow itself always runs with -j1. Under a parallel make the stock flow asks for
# 2_1_floorplan.sdc, which has no rule, before the floorplan step has written it.
$(BUILD)/flow_z%/summary.txt: $(BUILD)/flow_z%/top.sv syn/config.mk syn/constraint.sdc syn/pnr_report.tcl pnr-force
	@echo "layout $(call stem_unit,$*) at Z = $(call stem_size,$*), log in $(@D)/flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_LAYOUT)
else
	@$(PNR_LAYOUT)
endif

pnr-force:


# the whole block at Z = 64 to synthesis and floorplan timing, too large to lay out
# With the 2 um macro halo of the unit layouts the power grid stopped on a narrow M2
# channel between macros that it could not repair (PDN-0179), so the block takes 4 um.
PNR_BLOCK_HALO := 4 4
.PHONY: pnr-block-synth
pnr-block-synth:
	nice $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/flow_z$(PNR_Z) \
		FLOW_VARIANT=z$(PNR_Z) Z=$(PNR_Z) NUM_CORES=$(PNR_CORES) MACRO_PLACE_HALO="$(PNR_BLOCK_HALO)" synth floorplan

# min-sum core in parts, outside CI

# No size brings tvn_ms under the 40,000 cells of one layout, so its datapath and its slot
# memory are laid out as blocks of the stock flow (BLOCKS) and the rest of the core as
# their parent, which takes each block as a macro through the block's abstract. Both
# slots are instances of the one slot memory block.
PNR_MS_Z := $(PNR_Z_tvn_ms)
PNR_MS_BLOCKS := tvn_ms_datapath tvn_ms_slot_memory
PNR_MS_PARTS := $(PNR_MS_BLOCKS) tvn_ms
pnr_ms_folder = $(BUILD)/flow_z$(PNR_MS_Z)_$(if $(filter tvn_ms,$(1)),tvn_ms_parent,$(1))
PNR_MS_PARENT := $(call pnr_ms_folder,tvn_ms)

# A block is synthesized from its own module, whose ports are flat already. UNIT still
# names it, so that its port delays count from the clock at one of its flops. A block
# routes on M2 to M5 only, the layers of its power grid, because the parent joins that
# grid with M6 straps across the block, which the abstract of a block routed higher
# obstructs (PDN-0006).
pnr_ms_block_args = UNIT=$(1) DESIGN_NAME=$(1) VERILOG_TOP_PARAMS="Z $(PNR_MS_Z)" MAX_ROUTING_LAYER=M5 \
	$(PNR_MS_ARGS_$(1))

# The slot memory's six RAM macros sit in a row along the bottom of its core, which
# is sized at 20 % so that each macro has a 12 um gap for its pin wires. Its 3,000
# or so macro write pins each need about three hold buffers against the 50 ps
# library hold time, more than half its instances, so its repair may add up to 80 %.
# No port is placed beside the 43 um tall macro row, on the bottom edge or the lowest
# 50 um of a side edge, because pins there left global routing with overflow.
PNR_MS_ARGS_tvn_ms_slot_memory = CORE_UTILIZATION=20 MACRO_PLACEMENT_TCL=$(CURDIR)/syn/ms_slot_macro_place.tcl \
	REPAIR_BUFFER_PERCENT=80 PLACE_PINS_ARGS="-exclude bottom:* -exclude left:0-50 -exclude right:0-50"

# The parent's 9,000 cells fill 1 % of its core, and in timing-driven global placement
# the overflow swung between 0.3 and 0.7 for 3,800 iterations, so it places without
# the timing and routability modes.
# The blocks cover most of the parent's core, and a clock tree that routes around them
# left 270 ps of skew between the parent's own flops at the fast corner, more than hold
# repair could make up. Its tree is therefore built across the blocks, and placement
# moves each tree buffer off a block to the nearest free site.
# The parent reads the blocks from their timing models and not from their sources.
# Yosys rejects a parameter on a cell whose module came from a timing model, and slang
# passes every parameter of a blackboxed source to its cells, so the block sources are
# left out. The Z of each block instance is then a parameter that slang cannot find,
# which is made a warning.
PNR_MS_PARENT_TOP := $(call pnr_folder,tvn_ms)/top.sv
PNR_MS_PARENT_RTL := $(filter-out $(foreach block,$(PNR_MS_BLOCKS),%/$(block).sv),$(PNR_RTL))
PNR_MS_PARENT_ARGS = UNIT=tvn_ms UNIT_TOP=$(CURDIR)/$(PNR_MS_PARENT_TOP) BLOCKS="$(PNR_MS_BLOCKS)" \
	VERILOG_FILES="$(addprefix $(CURDIR)/,$(PNR_MS_PARENT_RTL) $(PNR_MS_PARENT_TOP))" \
	SYNTH_SLANG_ARGS=-Wno-error=undefined-param-override MACRO_PLACEMENT_TCL=$(CURDIR)/syn/ms_macro_place.tcl \
	GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 \
	CTS_ARGS="-sink_clustering_enable -repair_clock_nets -no_obstruction_aware"
pnr_ms_args = $(if $(filter tvn_ms,$(1)),$(PNR_MS_PARENT_ARGS),$(call pnr_ms_block_args,$(1)))
pnr_ms_flow = $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(call pnr_ms_folder,$(1)) FLOW_VARIANT=z$(PNR_MS_Z) Z=$(PNR_MS_Z) \
	NUM_CORES=$(PNR_CORES) PDN_TCL=$(CURDIR)/syn/ms_pdn.tcl POST_MACRO_PLACE_TCL=$(CURDIR)/syn/macro_check.tcl \
	$(call pnr_ms_args,$(1))

# The stock flow looks for a block's abstract under the parent's own results, named
# after the parent, and there each block's results are linked.
PNR_MS_LINKS = mkdir -p $(PNR_MS_PARENT)/results/asap7 && \
	$(foreach block,$(PNR_MS_BLOCKS),ln -sfn $(CURDIR)/$(call pnr_ms_folder,$(block))/results/asap7/$(block)_z$(PNR_MS_Z) \
		$(PNR_MS_PARENT)/results/asap7/tvn_ms_z$(PNR_MS_Z)_$(block) &&) true

# The abstract is written twice. Without CORNERS the stock flow writes the one model
# that BLOCKS reads (of the slow corner), and with CORNERS one model per corner, which
# the parent's corners read in its place (syn/config.mk).
# The old abstract is removed first, so that a block whose run fails leaves none.
PNR_MS_VIEWS := .lef _typ.lib _WC.lib _BC.lib
pnr_ms_abstract_files = $(addprefix $(@D)/results/asap7/$(1)_z$(PNR_MS_Z)/z$(PNR_MS_Z)/$(1),$(PNR_MS_VIEWS))
pnr_ms_abstract = $(if $(filter tvn_ms,$(1)),,&& $(call pnr_ms_flow,$(1)) CORNERS= $(2) && $(call pnr_ms_flow,$(1)) $(2))

# flow steps $(2) of part $(1) at niceness PNR_NICE and then, for a block, the abstract
# step $(4), with log, wall time and peak memory under the stem $(3)
pnr_ms_run = start=$$(date +%s); step=$$(( $(PNR_NICE) - $$(nice) )); \
	$(if $(filter tvn_ms,$(1)),,rm -f $(call pnr_ms_abstract_files,$(1));) \
	/usr/bin/time -f "%M" -o $(@D)/$(3)peak_kb.txt nice -n $$(( step > 0 ? step : 0 )) sh -c '$(call pnr_ms_flow,$(1)) $(2) \
		$(call pnr_ms_abstract,$(1),$(4))' >$(@D)/$(3)flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) >$(@D)/$(3)seconds.txt

# Every abstract must be there before the parent starts, since the stock flow would
# otherwise build a missing one from a block configuration that this project does not
# have.
PNR_MS_ABSTRACT_CHECK = for block in $(PNR_MS_BLOCKS); do \
		for view in $(foreach view,$(PNR_MS_VIEWS),$${block}$(view)); do \
			test -f $(PNR_MS_PARENT)/results/asap7/tvn_ms_z$(PNR_MS_Z)_$$block/z$(PNR_MS_Z)/$$view || \
			{ echo "no abstract $$view of $$block"; exit 1; }; \
		done; \
	done

# synthesis and floorplan of each part
PNR_MS_FLOORPLANS := $(foreach part,$(PNR_MS_PARTS),$(call pnr_ms_folder,$(part))/floorplan.txt)
PNR_MS_FLOORPLAN_RUN = $(call pnr_ms_run,$(PART),synth floorplan,floorplan_,do-generate_abstract ABSTRACT_SOURCE=2_floorplan); \
	$(PYTHON) syn/floorplan_summary.py --part $(PART) --size $(PNR_MS_Z) --flow $(@D) --stem floorplan_ \
		--status $$status >$@.tmp; \
	mv $@.tmp $@

# the whole stock flow of each part, each block to its abstract
PNR_MS_SUMMARIES := $(foreach part,$(PNR_MS_PARTS),$(call pnr_ms_folder,$(part))/summary.txt)
PNR_MS_LAYOUT_RUN = $(call pnr_ms_run,$(PART),finish,,generate_abstract); \
	$(PYTHON) syn/pnr_summary.py --unit $(PART) --size $(PNR_MS_Z) --flow $(@D) --status $$status >$@.tmp; \
	mv $@.tmp $@

$(foreach block,$(PNR_MS_BLOCKS),$(call pnr_ms_folder,$(block))/floorplan.txt $(call pnr_ms_folder,$(block))/summary.txt): \
	PART = $(patsubst $(BUILD)/flow_z$(PNR_MS_Z)_%,%,$(@D))
$(PNR_MS_PARENT)/floorplan.txt $(PNR_MS_PARENT)/summary.txt: PART = tvn_ms

$(foreach block,$(PNR_MS_BLOCKS),$(call pnr_ms_folder,$(block))/floorplan.txt): $(PNR_RTL) syn/config.mk \
	syn/constraint.sdc syn/ms_pdn.tcl syn/macro_check.tcl syn/ms_slot_macro_place.tcl syn/macro_place_lib.tcl syn/floorplan_summary.py pnr-force
	@mkdir -p $(@D)
	@echo "synthesis and floorplan of $(PART) at Z = $(PNR_MS_Z), log in $(@D)/floorplan_flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_MS_FLOORPLAN_RUN)
else
	@$(PNR_MS_FLOORPLAN_RUN)
endif

$(PNR_MS_PARENT)/floorplan.txt: $(PNR_MS_PARENT_TOP) \
	$(foreach block,$(PNR_MS_BLOCKS),$(call pnr_ms_folder,$(block))/floorplan.txt) syn/ms_macro_place.tcl syn/macro_place_lib.tcl syn/floorplan_summary.py \
	pnr-force
	@mkdir -p $(@D)
	@$(PNR_MS_LINKS)
	@$(PNR_MS_ABSTRACT_CHECK)
	@echo "synthesis and floorplan of the tvn_ms parent at Z = $(PNR_MS_Z), log in $(@D)/floorplan_flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_MS_FLOORPLAN_RUN)
else
	@$(PNR_MS_FLOORPLAN_RUN)
endif

$(foreach block,$(PNR_MS_BLOCKS),$(call pnr_ms_folder,$(block))/summary.txt): $(PNR_RTL) syn/config.mk \
	syn/constraint.sdc syn/ms_pdn.tcl syn/macro_check.tcl syn/ms_slot_macro_place.tcl syn/macro_place_lib.tcl syn/pnr_report.tcl pnr-force
	@mkdir -p $(@D)
	@echo "layout $(PART) at Z = $(PNR_MS_Z), log in $(@D)/flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_MS_LAYOUT_RUN)
else
	@$(PNR_MS_LAYOUT_RUN)
endif

$(PNR_MS_PARENT)/summary.txt: $(PNR_MS_PARENT_TOP) \
	$(foreach block,$(PNR_MS_BLOCKS),$(call pnr_ms_folder,$(block))/summary.txt) syn/ms_macro_place.tcl syn/macro_place_lib.tcl syn/pnr_report.tcl \
	pnr-force
	@mkdir -p $(@D)
	@$(PNR_MS_LINKS)
	@$(PNR_MS_ABSTRACT_CHECK)
	@echo "layout the tvn_ms parent at Z = $(PNR_MS_Z), log in $(@D)/flow.log"
ifeq ($(findstring n,$(firstword -$(MAKEFLAGS))),)
	+@$(PNR_MS_LAYOUT_RUN)
else
	@$(PNR_MS_LAYOUT_RUN)
endif

.PHONY: pnr-ms pnr-ms-floorplan

pnr-ms: $(PNR_MS_SUMMARIES)
	@$(PYTHON) syn/pnr_summary.py --table $(join $(addsuffix =,$(PNR_MS_PARTS)),$(PNR_MS_SUMMARIES))

pnr-ms-floorplan: $(PNR_MS_FLOORPLANS)
	@$(PYTHON) syn/floorplan_summary.py --table $(join $(addsuffix =,$(PNR_MS_PARTS)),$(PNR_MS_FLOORPLANS))

# Every unit is laid out whole but the min-sum core, which make pnr lays out in its parts.
PNR_WHOLE_UNITS = $(filter-out tvn_ms,$(UNITS))
PNR_SUMMARIES = $(foreach unit,$(PNR_WHOLE_UNITS),$(unit)=$(call pnr_folder,$(unit))/summary.txt) \
	$(if $(filter tvn_ms,$(UNITS)),$(join $(addsuffix =,$(PNR_MS_PARTS)),$(PNR_MS_SUMMARIES)))

pnr-units: $(foreach unit,$(PNR_WHOLE_UNITS),$(call pnr_folder,$(unit))/summary.txt) \
	$(if $(filter tvn_ms,$(UNITS)),$(PNR_MS_SUMMARIES))
	@$(PYTHON) syn/pnr_summary.py --table $(PNR_SUMMARIES)

# Finished layouts timed again at both corners on their own extracted wires, under
# the SDC of the tree, for port budgets that changed after a layout ran. The unit's
# RTL must be that of its layout. The flow line names $(MAKE) only through this
# variable, so that make -n prints it and runs nothing.
PNR_RETIME_RUN = status=0; for unit in $(PNR_WHOLE_UNITS); do \
	  folder=$(CURDIR)/$(BUILD)/flow_z$(PNR_Z)_$$unit; \
	  reports=$$folder/reports/asap7/$${unit}_z$(PNR_Z)/z$(PNR_Z); \
	  rm -f $$reports/retime_summary.txt $$reports/retime_setup.rpt $$reports/retime_worst_setup.rpt; \
	  if [ -f $$folder/results/asap7/$${unit}_z$(PNR_Z)/z$(PNR_Z)/6_final.spef ]; then \
	    nice $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	      WORK_HOME=$$folder FLOW_VARIANT=z$(PNR_Z) Z=$(PNR_Z) UNIT=$$unit UNIT_TOP=$$folder/top.sv \
	      NUM_CORES=1 RUN_SCRIPT=$(CURDIR)/syn/retime.tcl RUN_LOG_NAME_STEM=retime run \
	      >$$folder/retime.log 2>&1; \
	  fi; \
	  if [ -f $$reports/retime_summary.txt ]; then echo "$$unit $$(cat $$reports/retime_summary.txt)"; \
	  else echo "$$unit FAIL no finished layout or timing"; fi; \
	  grep -q '^PASS' $$reports/retime_summary.txt 2>/dev/null || status=1; \
	done; exit $$status

.PHONY: pnr-retime
pnr-retime:
	@$(PNR_RETIME_RUN)

# the table of the layouts already run, a unit without a summary failing
.PHONY: pnr-summary
pnr-summary:
	@$(PYTHON) syn/pnr_summary.py --table $(PNR_SUMMARIES)
