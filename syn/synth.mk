# Full-size synthesis with the OpenROAD flow, then timing at both corners
SYNTH_DIR ?= $(abspath $(BUILD))/synth
SYNTH_CONFIG := $(CURDIR)/syn/config.mk
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/abt_top/base
STA ?= sta
ORFS = $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_DIR)
SYNTH_STA = ABT_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
  ABT_SDC=$(CURDIR)/syn/constraint.sdc \
  ABT_REPORT_DIR=$(SYNTH_DIR)/reports \
  ABT_WC_LIBS="$$($(ORFS) -s print-WC_LIB_FILES | sed 's/^[^:]*://')" \
  ABT_BC_LIBS="$$($(ORFS) -s print-BC_LIB_FILES | sed 's/^[^:]*://')" \
  $(STA) -no_init -no_splash -exit syn/sta.tcl

.PHONY: synth synth-sta

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp $(ORFS) synth
	$(SYNTH_STA)

# Timing again on the netlist that synth left in SYNTH_DIR
synth-sta:
	$(SYNTH_STA)
