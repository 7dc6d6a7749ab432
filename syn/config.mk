# one config for both sizes: make synth uses Z = 512, make pnr uses Z = 64
export Z ?= 64
export PLATFORM = asap7
export DESIGN_NAME = tvn_top
export DESIGN_NICKNAME = tvn_top_z$(Z)

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell grep -v '^-' $(PROJECT_ROOT)/rtl/tvn_top.f))
export VERILOG_TOP_PARAMS = Z $(Z)
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
	fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# yosys turns the constant schedule and shift tables into ROMs and counts them as
# memories, the largest 512 x 36 bits; they map to logic, while every RAM over
# 4,096 bits sits in macros behind the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 18432

# units above this size (NAND2 equivalents) keep their own module in the
# netlist, so the synthesis report gives cells and area by unit
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000

export CORNER = WC
export CORNERS = WC BC
# BLOCKS adds each block's slow-corner model (_typ.lib) to ADDITIONAL_LIBS, which
# synthesis reads. At the two corners it is replaced by the block's model of that
# corner, so that hold at the block pins is timed with the block's fast clock tree.
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS:%_typ.lib=%_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS:%_typ.lib=%_BC.lib)

# Hold is repaired after clock-tree synthesis and again after global routing, on
# estimated wires at both corners, and nothing repairs it after detailed routing.
# Both repairs aim 20 ps past zero for the fast-corner hold that the extracted wires
# of the final layout take, or at the unit's own margin below. A trial at 30 ps
# stopped in the register block at the stock buffer limit and has not been repeated
# with the limit below.
export HOLD_SLACK_MARGIN = $(or $(HOLD_SLACK_MARGIN_$(UNIT)),20)
# Detailed routing took up to 21.4 ps of fast-corner hold at the write pins of the
# rebuild unit's member RAM and accumulator register files.
HOLD_SLACK_MARGIN_tvn_rbd = 30
# In the min-sum slot memory the worst hold slack fell from +20.0 ps after the last
# repair to -4.5 ps after extraction, at the write-data pins of a register file.
HOLD_SLACK_MARGIN_tvn_ms_slot_memory = 35
# In the min-sum parent the worst hold slack fell from +20.1 ps after the last repair
# to -16.6 ps after extraction, at inputs of a slot memory block whose clock arrives
# over long wires.
HOLD_SLACK_MARGIN_tvn_ms = 50

# Repair may add buffers up to this share of the instances, against 20 % in the
# stock flow. Every input of a unit top has 20 ps of hold delay against 50 ps of
# clock uncertainty, so a small unit with many inputs needs more hold buffers than
# the stock share. The tracker stopped after clock-tree synthesis at 1,056 buffers,
# its first repair pass only half done.
export REPAIR_BUFFER_PERCENT = 50
# passes of hold repair after the stock repair on global-route parasitics, for
# the slack that legalization and rerouting of its buffers take (syn/grt_hold_repair.tcl)
export HOLD_REPAIR_PASSES = 4
export PRE_CTS_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/grt_hold_repair.tcl

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# make pnr lays out one unit a run, behind the flat-port top that syn/unit_top.py
# writes, because the block at Z = 64 is far past what one layout can take
ifneq ($(UNIT),)
export UNIT
export DESIGN_NAME = $(UNIT)_flat
export DESIGN_NICKNAME = $(UNIT)_z$(Z)
export VERILOG_FILES += $(UNIT_TOP)
# the tvn_top net of each port, which gives its delay in the SDC
export UNIT_PORT_NETS = $(if $(UNIT_TOP),$(dir $(UNIT_TOP))port_nets.tcl)
export VERILOG_TOP_PARAMS =
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/pnr_report.tcl
# the worst hold endpoints on global-route parasitics, to be set against those after
# extraction, because only the final report saw the hold that detailed routing takes
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/grt_report.tcl
endif
