# Gate-level runs on the netlist that make synth leaves (default build)
GATE_NETLIST ?= $(SYNTH_RESULTS)/1_2_yosys.v
GATE_DIR = $(BUILD)/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TEST ?= smoke
GATE_JOBS ?= 2

.PHONY: gate gate-reset gate-test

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
# in. The RTL checkers are left out because they bind to RTL signals. The
# netlist is large, so the build keeps to GATE_JOBS jobs.
$(GATE_DIR)/tb/Vabt_tb: $(GATE_NETLIST) $(filter-out $(TB_RTL) $(TB_SVA),$(TB_DEPS)) dv/gate/abt_gate_cells.v
	@mkdir -p $(GATE_DIR)/tb
	$(VERILATOR) $(subst -j $(TB_JOBS),-j $(GATE_JOBS),$(TB_VFLAGS)) -Wno-SPECIFYIGN -Wno-PINNOTFOUND -GGSTAGE_EN=1 -GXLINK_EN=1 \
	  --Mdir $(GATE_DIR)/tb -o Vabt_tb $(GATE_NETLIST) \
	  $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v)) dv/gate/abt_gate_cells.v \
	  dv/models/fakeram7_128x64.v $(TB_SRCS) $(TB_DIR)/abt_tb_dpi.c \
	  > $(GATE_DIR)/tb/build.log 2>&1 || { tail -n 40 $(GATE_DIR)/tb/build.log; exit 1; }

gate-test: $(GATE_DIR)/tb/Vabt_tb
	@set -o pipefail; $(GATE_DIR)/tb/Vabt_tb +TEST=$(GATE_TEST) +SEED=1 +verilator+seed+1 \
	  +verilator+rand+reset+2 +verilator+quiet 2>&1 | tee $(GATE_DIR)/test.log
	@grep -q '^TEST PASS' $(GATE_DIR)/test.log && ! grep -q '^TEST FAIL' $(GATE_DIR)/test.log
