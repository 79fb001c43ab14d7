# Walker unit testbench, built with and without the G stage
WALKER_DIR := dv/unit/walker
WALKER_BUILD := $(BUILD)/walker
WALKER_RTL := rtl/abt_fifo.v rtl/abt_rr_arbiter.v rtl/abt_pte_check.v rtl/abt_walker_step.v \
	rtl/abt_walker.v rtl/abt_walk_cache_vs.v rtl/abt_walk_cache_g.v
WALKER_TB := dv/sva/abt_walker_sva.sv dv/sva/abt_walk_cache_sva.sv \
	$(WALKER_DIR)/walker_tb_pkg.sv $(WALKER_DIR)/tb_walker.sv
WALKER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
	--x-assign unique --x-initial unique -Irtl --top-module tb_walker \
	-CFLAGS -O1 -j $(or $(JOBS),4)
WALKER_RUN := +verilator+rand+reset+2 +verilator+seed+7

$(WALKER_BUILD)/g1/Vtb_walker: $(WALKER_RTL) $(WALKER_TB) $(WALKER_DIR)/unit.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(WALKER_VFLAGS) -GGSTAGE_EN=1 -Mdir $(WALKER_BUILD)/g1 $(WALKER_RTL) $(WALKER_TB)

$(WALKER_BUILD)/g0/Vtb_walker: $(WALKER_RTL) $(WALKER_TB) $(WALKER_DIR)/unit.mk
	@mkdir -p $(dir $@)
	$(VERILATOR) $(WALKER_VFLAGS) -GGSTAGE_EN=0 -Mdir $(WALKER_BUILD)/g0 $(WALKER_RTL) $(WALKER_TB)

.PHONY: test-walker
test-walker: $(WALKER_BUILD)/g1/Vtb_walker $(WALKER_BUILD)/g0/Vtb_walker
	$(WALKER_BUILD)/g1/Vtb_walker $(WALKER_RUN) +seed=11
	$(WALKER_BUILD)/g0/Vtb_walker $(WALKER_RUN) +seed=12

UNIT_TESTS += test-walker
