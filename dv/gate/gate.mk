# Gate-level runs on the netlist that make synth leaves (default build)
GATE_NETLIST ?= $(SYNTH_RESULTS)/1_2_yosys.v
GATE_DIR = $(BUILD)/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TEST ?= smoke
GATE_JOBS ?= 3

.PHONY: gate gate-reset gate-test gate-units FORCE

gate: gate-reset gate-test

$(GATE_NETLIST):
	@echo "gate: no netlist $@, run make synth first"
	@exit 1

# Reset from X in Icarus with the PDK's cell models
gate-reset: $(GATE_NETLIST)
	bash dv/gate/reset_check.sh $(GATE_DIR)/reset $(GATE_NETLIST) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v dv/models/fakeram7_128x64.v

# One top-level test in Verilator on the netlist. The PDK's flop models are
# UDP tables, which Verilator cannot read, so a two-state flop model stands
# in. The RTL checkers are left out because they bind to RTL signals.
#
# Verilator's inlining spends time that grows with the square of the number
# of instances of each cell type, so each unit module under abt_top is
# verilated and compiled as a library of its own, GATE_JOBS at a time, and
# the testbench sees it through the wrapper that Verilator writes for it.
# Verilator's own hierarchical mode would do the same, but it hands every
# block the testbench's sources and --timing, and a library build with
# delays and --timing is refused.
GATE_MODELS = $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v)) \
  dv/gate/abt_gate_cells.v dv/models/fakeram7_128x64.v
GATE_VFLAGS = $(TB_VFLAGS) -Wno-SPECIFYIGN -Wno-PINNOTFOUND -GGSTAGE_EN=1 -GXLINK_EN=1

# Unit netlists, each one module named as in the RTL, for make gate-units,
# and the SLICE_ID that a slice netlist was synthesized with
GATE_UNIT_NETLISTS ?=
GATE_SLICE_ID ?=

# dir, netlists. The RTL of every unit that the netlists do not hold stays
# in the build, so a whole netlist leaves none. The list of netlists is kept
# in a file, so that a build from other netlists is never taken for this one.
define gate_tb
$(1)/netlists.txt: FORCE
	@mkdir -p $$(@D)
	@echo '$(2) $(GATE_SLICE_ID)' | cmp -s - $$@ || echo '$(2) $(GATE_SLICE_ID)' > $$@

$(1)/Vabt_tb: $(1)/netlists.txt $(2) $(TB_DEPS) $(GATE_MODELS) dv/gate/build_blocks.sh
	@test -n "$(2)" || { echo "gate: no netlist given"; exit 1; }
	@mkdir -p $$(@D)
	GATE_SLICE_ID=$(GATE_SLICE_ID) bash dv/gate/build_blocks.sh $(abspath $(1))/blocks $(GATE_JOBS) $(2) -- $(GATE_MODELS)
	$(VERILATOR) $(GATE_VFLAGS) --Mdir $(1) -o Vabt_tb $(GATE_MODELS) $(1)/blocks/top.v \
	  $$$$(test -s $(1)/blocks/top.v || for f in $(TB_RTL); do \
	    grep -qx "$$$$(basename $$$$f .v)" $(1)/blocks/blocks.txt || echo $$$$f; done) \
	  $$$$(ls $(1)/blocks/abt_slice_rtl.v 2>/dev/null) \
	  $$$$(sed 's|.*|$(abspath $(1))/blocks/&/&.sv $(abspath $(1))/blocks/&/lib&.a|' $(1)/blocks/blocks.txt) \
	  $(TB_SRCS) $(TB_DIR)/abt_tb_dpi.c > $(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; exit 1; }
	+$$(VL_MAKE) -j $(GATE_JOBS) -C $(1) -f Vabt_tb.mk Vabt_tb >> $(1)/build.log 2>&1 || \
	  { tail -n 40 $(1)/build.log; exit 1; }

# The test is short, so its model is compiled without optimization too
$(1)/Vabt_tb: VL_OPT = -O0
endef
$(eval $(call gate_tb,$(GATE_DIR)/tb,$(GATE_NETLIST)))
$(eval $(call gate_tb,$(GATE_DIR)/units,$(GATE_UNIT_NETLISTS)))

define gate_run
	@set -o pipefail; $(1)/Vabt_tb +TEST=$(GATE_TEST) +SEED=1 +verilator+seed+1 \
	  +verilator+rand+reset+2 +verilator+quiet 2>&1 | tee $(1)/test.log
	@grep -q '^TEST PASS' $(1)/test.log && ! grep -q '^TEST FAIL' $(1)/test.log
endef

gate-test: $(GATE_DIR)/tb/Vabt_tb
	$(call gate_run,$(GATE_DIR)/tb)

# The same test with unit netlists in place of their RTL
gate-units: $(GATE_DIR)/units/Vabt_tb
	$(call gate_run,$(GATE_DIR)/units)
