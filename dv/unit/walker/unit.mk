# Walker unit testbench, built with and without the G stage
WALKER_DIR := dv/unit/walker
WALKER_BUILD := $(BUILD)/walker
WALKER_RTL := rtl/abt_fifo.v rtl/abt_rr_arbiter.v rtl/abt_pte_check.v rtl/abt_walker_step.v \
	rtl/abt_walker.v rtl/abt_walk_cache_vs.v rtl/abt_walk_cache_g.v
WALKER_TB := dv/sva/abt_walker_sva.sv dv/sva/abt_walk_cache_sva.sv \
	$(WALKER_DIR)/walker_tb_pkg.sv $(WALKER_DIR)/tb_walker.sv
WALKER_VFLAGS := $(VL_EXE) --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
	--x-assign unique --x-initial unique -Irtl --top-module tb_walker \
	-CFLAGS -O1 $(COV_VFLAGS)
WALKER_RUN := +verilator+rand+reset+2 +verilator+seed+7

$(WALKER_BUILD)/g%/Vtb_walker: $(WALKER_RTL) $(WALKER_TB) $(WALKER_DIR)/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) $(WALKER_VFLAGS) -GGSTAGE_EN=$* -Mdir $(@D) $(WALKER_RTL) $(WALKER_TB) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(VL_MAKE) -C $(@D) -f Vtb_walker.mk Vtb_walker >> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: test-walker bin-test-walker
bin-test-walker: $(WALKER_BUILD)/g1/Vtb_walker $(WALKER_BUILD)/g0/Vtb_walker

test-walker: bin-test-walker
	$(call cov_clear,test-walker.g1 test-walker.g0)
	$(WALKER_BUILD)/g1/Vtb_walker $(WALKER_RUN) +seed=11 $(call cov_file,test-walker.g1)
	$(WALKER_BUILD)/g0/Vtb_walker $(WALKER_RUN) +seed=12 $(call cov_file,test-walker.g0)

UNIT_TESTS += test-walker
TEST_BINS += $(WALKER_BUILD)/g1/Vtb_walker $(WALKER_BUILD)/g0/Vtb_walker
COV_RUNS += test-walker.g1 test-walker.g0
