# Layout unit by unit with the OpenROAD flow, largest unit first
PNR_DIR ?= $(abspath $(BUILD))/pnr
PNR_CORES ?= 6
PNR_UNITS := abt_miss_table abt_slice abt_walker abt_walk_cache_g abt_walk_cache_vs abt_ltag_map \
  abt_cmd_regs abt_pte_port abt_shootdown abt_xbar abt_core_port abt_xlink abt_scrubber
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk ABT_UNIT=$* WORK_HOME=$(PNR_DIR)/$* NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check

# Every unit runs even when one fails, and the target fails at the end
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-check; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }

# Each layout starts from an empty folder. The flow tracks neither the
# include file nor this config, and a step that crashed leaves its log, which
# the flow takes as done, so a layout resumed in place can be checked against
# the reports of an earlier run.
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && TMPDIR=/tmp $(PNR_FLOW) > run.log 2>&1 || { tail -20 run.log; exit 1; }
	python3 syn/pnr_check.py $(PNR_DIR)/$* $*

# Figures of every unit laid out so far, from the flow's reports
pnr-check:
	python3 syn/pnr_check.py $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit) $(unit))
