# OpenROAD flow configuration on ASAP7: the whole block for make synth, or
# one unit (ABT_UNIT) for make pnr
export PLATFORM = asap7
ABT_UNIT ?= abt_top
export DESIGN_NAME = $(ABT_UNIT)
export DESIGN_NICKNAME ?= $(ABT_UNIT)
ABT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(ABT_ROOT)/,$(filter %.v,$(shell cat $(ABT_ROOT)/rtl/abt.f)))
export VERILOG_INCLUDE_DIRS = $(ABT_ROOT)/rtl
export VERILOG_DEFINES = -D ABT_FAKERAM
export SDC_FILE = $(ABT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
ABT_GSTAGE_EN ?= 1
ABT_XLINK_EN ?= 1
ABT_TOP_PARAMS = -G GSTAGE_EN=$(ABT_GSTAGE_EN) -G XLINK_EN=$(ABT_XLINK_EN)
export SYNTH_SLANG_ARGS = --unroll-limit=100000 $(if $(filter abt_top,$(ABT_UNIT)),$(ABT_TOP_PARAMS))

# Slice arrays map to the one-port 128x64 fakeram macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# Units with many ports for their logic get a die sized by the pin count
# (about 0.3 um of edge a pin) rather than by the logic, to leave the pins
# room for access. The tag map gets less, 0.15 um a pin, because its
# eviction pick, key read and resolve span every tag and miss setup on
# wire across a larger die.
ABT_UTILIZATION_abt_core_port = 8
ABT_UTILIZATION_abt_xbar = 12
ABT_UTILIZATION_abt_cmd_regs = 7
ABT_UTILIZATION_abt_ltag_map = 35
ABT_UTILIZATION_abt_shootdown = 4
ifneq ($(ABT_UNIT),abt_slice)
export CORE_UTILIZATION ?= $(or $(ABT_UTILIZATION_$(ABT_UNIT)),40)
endif
export PLACE_DENSITY ?= 0.55

# The full miss table (116,000 cells) does not fit this machine's memory in
# one layout, so it is laid out with four IDs per core (32 entries) and
# eight walk contexts, which keeps its structure and halves each search.
ifeq ($(ABT_UNIT),abt_miss_table)
export VERILOG_DEFINES += -D ABT_NID=4 -D ABT_ID_W=2 -D ABT_NCTX=8 -D ABT_CTX_W=3
endif

# The full slice (51,700 cells and 16 macros) ran out of memory in detailed
# routing here, so it is laid out with 8 superpage entries instead of 32.
# That keeps all 16 macros, the way array and the superpage search, and
# only takes two levels off the superpage match tree, so the slice's
# timing is a little optimistic there. The macros are placed by hand in
# four columns facing two logic channels (syn/slice_macros.tcl), because
# the macro placer lined them along the die edge, where they crowded the
# IO pins and the router failed to converge.
ifeq ($(ABT_UNIT),abt_slice)
export VERILOG_DEFINES += -D ABT_NSP=8
export DIE_AREA = 0 0 150 150
export CORE_AREA = 1.026 1.08 148.974 148.92
export MACRO_PLACEMENT_TCL = $(ABT_ROOT)/syn/slice_macros.tcl
# Detailed routing costs the result path (cmp_tag to res_xlate) about 20 ps
# against the global route's estimate, so the slice's setup repair aims
# 40 ps above zero.
export SETUP_SLACK_MARGIN = 40
endif

# The G cache's clear VMID arrives late and gates the insertion, which
# enables every entry's PPN register; detailed routing cost that path about
# 20 ps against the global route's estimate, so setup repair aims 40 ps
# above zero, as for the slice.
ifeq ($(ABT_UNIT),abt_walk_cache_g)
export SETUP_SLACK_MARGIN = 40
endif

# Left to the IO placer, the walker's active mask pins and its split report
# land on opposite edges, 120 um apart on a path that crosses the unit in
# the same cycle, so those pins are placed together.
ifeq ($(ABT_UNIT),abt_walker)
export IO_CONSTRAINTS = $(ABT_ROOT)/syn/walker_pins.tcl
endif

# The tag map's retirement mask crosses it to ltag_active, and the sweep
# mask to sweep_need, in the same cycle, so each tag's two pins are placed
# side by side. Many of the map's paths end within a few ps of zero after
# global routing, so its setup repair aims 40 ps above zero, as for the
# slice.
ifeq ($(ABT_UNIT),abt_ltag_map)
export IO_CONSTRAINTS = $(ABT_ROOT)/syn/ltag_map_pins.tcl
export SETUP_SLACK_MARGIN = 40
endif

ifeq ($(ABT_UNIT),abt_top)
# Keep the slice, walker and map hierarchy so ABC maps each unit once
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
else
# Unit layouts: hold is repaired with a small margin at the fast corner,
# and the unit's ports are budgeted in the SDC by where they sit in
# abt_top. A larger margin makes the resizer pad every direct flop-to-flop
# path and run out of its buffer allowance in the flop-heavy units.
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100
export POST_FINAL_REPORT_TCL = $(ABT_ROOT)/syn/pnr_signoff.tcl
endif
