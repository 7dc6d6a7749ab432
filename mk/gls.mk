# gate-level simulation of the Z = 64 netlist that make pnr-block-synth writes, outside CI
GLS_BUILD := $(BUILD)/gls
GLS_RESULTS := $(BUILD)/flow_z64/results/asap7/tvn_top_z64/z64
GLS_NETLIST ?= $(firstword $(wildcard $(GLS_RESULTS)/1_synth.v $(GLS_RESULTS)/1_2_yosys.v))
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(wildcard $(GLS_CELL_DIR)/empty.v)
GLS_MACROS := $(wildcard rtl/macros/*.sv)
# verilator stalls inlining the netlist's cell instances, so its build reads a flat
# copy that yosys writes from the netlist and the combinational cell models, without their
# timing blocks and primitive tables, and with the flop of dv/gls
GLS_COMBINATIONAL_CELLS := $(foreach file,$(GLS_CELLS),$(if $(findstring _SEQ_,$(file)),,$(file)))
GLS_FLAT_CELLS := $(addprefix $(GLS_BUILD)/cells/,$(notdir $(GLS_COMBINATIONAL_CELLS)))
GLS_RESET_CYCLES ?= 1 8
GLS_IDLE_CYCLES ?= 500
# tb clean takes the zero-syndrome bypass on every page, tb hard brings in both decoders,
# tb write the encoder and tb rebuild the rebuild unit
GLS_TB_TESTS ?= clean hard write rebuild

# the top-level testbench files, listed here because tb.mk is read after this file
# TVN_GLS leaves out the monitors that probe inside tvn_top
GLS_TB_PACKAGES := rtl/common/tvn_pkg.sv dv/model/tvn_model_dpi_pkg.sv dv/tb/tvn_tb_pkg.sv
GLS_TB_FILES := $(GLS_TB_PACKAGES) dv/tb/tvn_tb_top.sv $(wildcard dv/tb/*.svh)
GLS_TB_C := dv/model/tvn_model.c dv/model/tvn_model_dpi.c

GLS_IVERILOG := iverilog -g2012 -Wno-timescale
GLS_VERILATOR := verilator --binary --timing --assert -j 4 -O1 --x-assign unique --x-initial unique +define+TVN_GLS \
	-Wno-fatal -Wno-lint -Wno-style $(VERILATOR_ELAB_ERRORS) --timescale 1ns/1ps -Idv/tb \
	-CFLAGS "-O1 -I$(abspath dv/model) -I$(abspath $(GLS_BUILD)/include)"

.PHONY: gls gls-netlist gls-reset gls-tb

gls: gls-reset gls-tb

# a missing netlist or cell library stops the run, so it never passes by default
gls-netlist:
	@test -n "$(GLS_NETLIST)" && test -f "$(GLS_NETLIST)" || { \
		echo "gls: FAIL, no netlist in $(GLS_RESULTS) (run make pnr-block-synth," \
			"or set GLS_NETLIST)"; exit 1; }
	@test -n "$(strip $(GLS_CELLS))" || { \
		echo "gls: FAIL, no ASAP7 cell models in $(GLS_CELL_DIR) (is FLOW_HOME set?)"; exit 1; }

# the netlist's top module is renamed, so that dv/gls/tvn_top.sv can stand in for the RTL top
# level with its parameters
$(GLS_BUILD)/tvn_top_netlist.v: $(GLS_NETLIST) | gls-netlist
	@mkdir -p $(@D)
	@sed -E 's/^module tvn_top[ ]*\(/module tvn_top_netlist(/' $< >$@.tmp
	@grep -q '^module tvn_top_netlist(' $@.tmp || { \
		echo "gls: FAIL, no module tvn_top in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

GLS_NETLIST_FILES := dv/gls/tvn_top.sv $(GLS_BUILD)/tvn_top_netlist.v $(GLS_MACROS)

# reset from unknown flops, nets and macro words in Icarus
$(GLS_BUILD)/reset.vvp: dv/gls/tvn_gls_reset_tb.sv $(GLS_NETLIST_FILES) | gls-netlist
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	 nice $(GLS_IVERILOG) -o $@ -s tvn_gls_reset_tb dv/gls/tvn_gls_reset_tb.sv $(GLS_NETLIST_FILES) \
		$(GLS_CELLS) >$(GLS_BUILD)/reset.build.log 2>&1 \
		|| { tail -n 30 $(GLS_BUILD)/reset.build.log; rm -f $@; exit 1; }; \
	 echo "gls reset: Icarus build took $$(( $$(date +%s) - start )) s"

# the run without reset must see unknown control outputs, or else the models started from
# known values and the runs with reset prove nothing
gls-reset: $(GLS_BUILD)/reset.vvp
	@status=0; \
	 for cycles in $(GLS_RESET_CYCLES) 0; do \
		log=$(GLS_BUILD)/reset_$$cycles.log; start=$$(date +%s); \
		nice vvp -n $< +reset_cycles=$$cycles +idle_cycles=$(GLS_IDLE_CYCLES) >$$log 2>&1; \
		seconds=$$(( $$(date +%s) - start )); \
		if [ $$cycles -eq 0 ]; then \
			grep '^gls reset: 0 reset cycles' $$log; \
			if grep -q '^gls reset: 0 reset cycles.*, [1-9][0-9]* with a control unknown' $$log; then \
				echo "gls reset: without reset the control outputs are unknown, as they must be"; \
			else \
				echo "gls reset: FAIL, control outputs are known without reset, so nothing started unknown"; \
				status=1; \
			fi; \
		else \
			grep '^gls reset:' $$log; \
			grep -q '^gls reset: PASS' $$log || status=1; \
		fi; \
		echo "gls reset: run with $$cycles reset cycles took $$seconds s"; \
	 done; \
	 exit $$status

# the top-level testbench against the netlist at Z = 64 with every option
$(GLS_BUILD)/include/tvn_code.h: rtl/common/tvn_code_pkg.sv dv/model/tvn_code.py
	@mkdir -p $(@D)
	$(PYTHON) dv/model/tvn_code.py $< $@

$(GLS_BUILD)/cells/%.v: $(GLS_CELL_DIR)/%.v
	@mkdir -p $(@D)
	@sed '/^\s*specify/,/^\s*endspecify/d; /^\s*primitive/,/^\s*endprimitive/d' $< >$@

$(GLS_BUILD)/tvn_top_netlist_flat.v: $(GLS_BUILD)/tvn_top_netlist.v $(GLS_FLAT_CELLS) dv/gls/tvn_gls_dff.v \
		$(GLS_MACROS) | gls-netlist
	@start=$$(date +%s); \
	 nice yosys -q -l $(GLS_BUILD)/flatten.log -p "read_verilog $(GLS_FLAT_CELLS) dv/gls/tvn_gls_dff.v; \
		read_verilog -sv -lib $(GLS_MACROS); read_verilog $<; hierarchy -top tvn_top_netlist; \
		setattr -mod -unset keep_hierarchy; flatten; proc; delete t:\$$scopeinfo; opt_clean -purge; \
		write_verilog -noattr $@.tmp" >/dev/null || { tail -n 20 $(GLS_BUILD)/flatten.log; exit 1; }; \
	 mv $@.tmp $@; \
	 echo "gls tb: Yosys flattening took $$(( $$(date +%s) - start )) s"

$(GLS_BUILD)/tb/Vtvn_tb_top: dv/gls/tvn_top.sv $(GLS_BUILD)/tvn_top_netlist_flat.v $(GLS_MACROS) \
		$(GLS_BUILD)/include/tvn_code.h $(GLS_TB_FILES) $(GLS_TB_C) | gls-netlist
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	 nice $(GLS_VERILATOR) --Mdir $(@D) --top-module tvn_tb_top -GZ=64 -GEnableBitFlip=1 \
		-GEnableTracker=1 -GEnableStats=1 $(GLS_TB_PACKAGES) dv/gls/tvn_top.sv \
		$(GLS_BUILD)/tvn_top_netlist_flat.v $(GLS_MACROS) \
		dv/tb/tvn_tb_top.sv $(GLS_TB_C) >$(GLS_BUILD)/tb.build.log 2>&1 \
		|| { tail -n 40 $(GLS_BUILD)/tb.build.log; exit 1; }; \
	 echo "gls tb: Verilator build took $$(( $$(date +%s) - start )) s"

gls-tb: $(GLS_BUILD)/tb/Vtvn_tb_top
	@status=0; \
	 for run in $(foreach test,$(GLS_TB_TESTS),$(test):$(TB_SEED_$(test))); do \
		test=$${run%%:*}; seed=$${run#*:}; log=$(GLS_BUILD)/tb_$$test.log; start=$$(date +%s); \
		if [ -z "$$seed" ]; then echo "gls tb: FAIL, no seed for test $$test"; status=1; continue; fi; \
		nice $< +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed >$$log 2>&1; \
		code=$$?; \
		grep '^tb ' $$log | tail -n 20; \
		echo "gls tb: run of $$test took $$(( $$(date +%s) - start )) s"; \
		if [ $$code -ne 0 ] || ! grep -q "^tb $$test: PASS" $$log; then \
			echo "gls tb: FAIL, $$test (see $$log)"; status=1; \
		fi; \
	 done; \
	 exit $$status
