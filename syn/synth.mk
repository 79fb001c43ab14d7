# Full-size synthesis with the OpenROAD flow, then timing at both corners.
# Each run starts from an empty folder, because the flow does not track the
# include file or the config.
SYNTH_DIR ?= $(abspath $(BUILD))/synth
SYNTH_CONFIG := $(CURDIR)/syn/config.mk
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/abt_top/base
STA ?= sta
ORFS = $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_DIR)
STA_LIBS = ABT_WC_LIBS="$$($(ORFS) -s print-WC_LIB_FILES | sed 's/^[^:]*://')" \
  ABT_BC_LIBS="$$($(ORFS) -s print-BC_LIB_FILES | sed 's/^[^:]*://')"
SYNTH_STA = ABT_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
  ABT_SDC=$(CURDIR)/syn/constraint.sdc \
  ABT_REPORT_DIR=$(SYNTH_DIR)/reports \
  $(STA_LIBS) $(STA) -no_init -no_splash -exit syn/sta.tcl

# One unit as it goes to layout (the reduced slice and miss table), timed
# before placement against its own budgets
UNIT_DIR = $(abspath $(BUILD))/synth-unit/$*
UNIT_ORFS = $(MAKE) --no-print-directory -C $(UNIT_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(UNIT_DIR) ABT_UNIT=$*

.PHONY: synth synth-sta

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp $(ORFS) synth
	$(SYNTH_STA)

# Timing again on the netlist that synth left in SYNTH_DIR
synth-sta:
	$(SYNTH_STA)

sta-%:
	@test -n "$(FLOW_HOME)" || { echo "sta: FLOW_HOME is not set"; exit 1; }
	rm -rf $(UNIT_DIR)
	@mkdir -p $(UNIT_DIR) $(SYNTH_DIR)
	TMPDIR=/tmp $(UNIT_ORFS) synth > $(UNIT_DIR)/synth.log 2>&1 || { tail -20 $(UNIT_DIR)/synth.log; exit 1; }
	DESIGN_NAME=$* ABT_NETLIST=$(UNIT_DIR)/results/asap7/$*/base/1_2_yosys.v \
	  ABT_SDC=$(CURDIR)/syn/constraint.sdc ABT_REPORT_DIR=$(UNIT_DIR)/reports \
	  $(STA_LIBS) $(STA) -no_init -no_splash -exit syn/sta.tcl
